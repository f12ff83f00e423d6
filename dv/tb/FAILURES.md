# Top-level test failures

Each case was judged against the interface specification. Expected values come
from the reference model or from the rule quoted. Rerun a case with
`make <test>`; the log is in `build/test/<test>/log`.

## Open

### SMEM bucket read rate below target (test-top-perf-smem)

- Stimulus: full size, 200 kb genome, fixed 300-cycle DRAM latency, every
  host channel always ready; 64 SMEM batches of 64 reads at minimum length 19
  posted on all 16 rings at once. The rate is taken over 30,000 cycles that
  start 20,000 cycles after the doorbells.
- Expected: at least 0.75 bucket reads per cycle on every DRAM port.
- Seen: 0.542 to 0.548 per port. Everything else passes: every record matches
  the model, no checker fires, and the run takes 1.64 extension steps per
  cycle over the whole run (model steps, target 1.5).

## Closed

### A batch fetched after a descriptor fetch error (test-top-err-desc)

The batch behind the failed descriptor completed with RING_FAULT, which the
test had expected to be ABORTED. The specification now says that a descriptor
not yet passed to decoding when its ring faults completes with RING_FAULT and
no reads, and that batches already decoded complete with ABORTED. The test
follows that rule and passes.

### SMEM read of a long run of A "hangs" (test-top-smem-list)

A read of 120 or more A ran for longer than the 40,000-cycle watchdog without a
host or DRAM transfer. It was a long search, not a hang: every step hits the
bucket cache, and the specification allows about a million cycles for such a
read. The watchdog now adds 25 cycles for every step of the longest read in
the open batches (the model's step count), and the test passes with reads of
200 and 320 A.

### Bound handshake checkers fire under full load (test-top-perf-count, test-top-perf-smem)

`kn_hs_chk: data changed before ready` fired in the clusters' request skid and
direct buffer. Neither performance run shows it any more, and the SMEM run no
longer stops near its end, which was the long run of A above.
