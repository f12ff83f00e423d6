# Top-level test failures

Each case was judged against the interface specification. Expected values come
from the reference model or from the rule quoted. Rerun a case with
`make <test>`; the log is in `build/test/<test>/log`.

## A batch fetched after a descriptor fetch error completes with RING_FAULT (test-top-err-desc)

- Stimulus: ring 0, descriptor slot 1 answered SLVERR (a 2-beat burst at
  slot 1 only); slots 1 and 2 posted with one doorbell. The engine fetches
  slot 2 in its own burst, which succeeds.
- Expected: seq 1 completes with RING_FAULT. Seq 2 was fetched without error,
  so it completes with ABORTED (Abort: "the ring's epochs complete in order
  with batch status ABORTED"; "A ring fault stops the ring the same way").
- Seen: seq 2 completes with batch status RING_FAULT (0x09). If RING_FAULT is
  the intended status for every batch of a faulted ring, the specification
  should say so and the test will follow.

## SMEM read of a long run of A hangs (test-top-smem-list)

- Stimulus: SMEM batch, minimum length 10, three reads: a run of N bases of
  A, 60 reference bases followed by N/2 A, and 100 reference bases. The
  reference holds a 300-base run of A.
- Expected: the model's records; the first read carries LIST_OVERFLOW when
  N = 200.
- Seen: N = 40, 64, 66, 70 and 100 pass. N = 120, 140, 170 and 200 hang at
  small and at full size: two summaries are written, then no host or DRAM
  transfer until the cycle watchdog.

## Bound handshake checkers fire under full load (test-top-perf-count, test-top-perf-smem)

- Stimulus: full size, 200 kb genome, fixed 300-cycle DRAM latency, every
  host channel always ready; 48 count batches of 128 reads (or 64 SMEM
  batches of 64 reads) posted on all 16 rings at once.
- Expected: no assertion fails.
- Seen: `kn_hs_chk: data changed before ready` in
  `tb.dut.g_cluster[3].u_cluster.u_req_skid.skid_chk.input_handshake` first
  (cycle 6,241 of the count run), then thousands of times in
  `g_cluster[*].u_cluster.u_ocache.direct_buffer.skid_chk.input_handshake`.
  The results of the count run still match the model. The small-size and
  random-latency tests do not reach this, so it looks tied to many misses
  going out as direct reads.
- The SMEM run also stops making progress near its end (no host or DRAM
  transfer for 40,000 cycles at cycle 541,542), which may be the long-run-of-A
  hang above, since the 200 kb genome holds a 300-base run of A.
