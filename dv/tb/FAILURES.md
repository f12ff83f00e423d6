# Top-level test failures

Each case was judged against the interface specification. Expected values come
from the reference model or from the rule quoted. Rerun a case with
`make <test>`; the log is in `build/test/<test>/log`.

## Open

No case is open.

## Closed

### Summary counts of a locate read taken by another read (test-top-reseed-sweep-summary)

- Stimulus: `make test-top-reseed-sweep-summary` repeats the first two
  batches of the sweep run `sweep-reseed-locate-1` (seed 7003, small sizes,
  model seed 161, 20 kb genome, no planted copies, counters compared). Batch
  0 is a locate job of 64 reads at minimum length 12, re-seed length 19,
  width 10 and cap 1 on ring 0. Batch 1 is a locate job of 64 reads from the
  shuffled length list at minimum length 1, re-seed length 19, width 1 and
  cap 3 on ring 1.
- Expected: each read's summary counts the SMEM records written for it and
  the position records reserved with them. The model and the records in
  host memory agree: in batch 1 read 55 (40 bases) has 21 SMEM records and
  36 positions, and read 63 (125 bases) 26 and 73.
- Seen: read 55's summary gives 22 and 39, and read 63's 25 and 70, both
  with status OK and CAPPED. One SMEM record with its three positions moved
  from read 63 to read 55. Every record is the model's, in order and in its
  slot, every position holds in the text, the completion's slot count is the
  model's, the reads compared with the plain BWA-MEM rounds agree, and every
  counter equals the traced searches.
- The whole sweep run (eight batches) moved counts between the pairs 35 and
  45 (9 SMEM records and 27 positions), 40 and 53 (4 and 6), and 37 and 56
  (1 and 2) of batch 1. The run `sweep-reseed-locate-4` (seed 7009, small
  sizes, 200 kb genome with planted copies, `make sweep-reseed-locate-4`)
  did the same in its batch 0 (locate, minimum length 12, re-seed length 1,
  width 65,535, cap 3): reads 9 (2 bases) and 18 (14 bases), which can hold
  no record, each showed one SMEM record and three positions, taken from
  reads 15 and 19. Its first batch alone with the copies batch passed.
- With re-seeding off (`make test-top-reseed-sweep-summary-off`, the same
  reads and settings) the summaries happened to be right, but the
  top-level checker reported at cycle 84,013 that a summary of cluster 3,
  context 2 passed one of its records. So the fault is not in re-seeding:
  a read's summary can overtake its last records, whose counts then go to
  the context's next read. With re-seeding on the checker stayed silent
  while the counts were wrong.
- The run `sweep-reseed-locate-7` (seed 7015, small sizes, 40 kb genome,
  `make sweep-reseed-locate-7`) did the same in two batches. In batch 3
  (minimum length 12, re-seed length 19, width 2, cap 3) read 14 (31 bases,
  no record) showed one SMEM record and three positions taken from read 17,
  and in batch 4 (minimum length 12, re-seed length 28, width 10, cap 60)
  read 51 (no record) showed one SMEM record and one position taken from
  read 63.
- Every failing run is a locate run on the small sizes (4 contexts and 4
  walk slots a cluster), three of the sweep's six. No SMEM run and no run at
  64 contexts or full size failed.
- Cause: a context was freed as its summary left it for the top-level
  summary slice. At the small sizes the walk queues fill, the result writer
  stops taking locate records, and the summary waits behind them, in one
  case for 1,275 cycles. With four contexts a cluster the freed context came
  back within a few hundred cycles, and its next read sent a record into the
  record slice. The slice holds a summary back while a record of its context
  is there, since it takes that record for one of the summary's own, so the
  next read's record went first and the result writer counted it in the
  previous read's summary. In the failing batch, read 55's summary entered
  the slice of cluster 0, context 1, at cycle 190,899, read 63's first record
  entered the record slice at cycle 190,985 and was taken at 190,998, and the
  summary at 190,999. With re-seeding off the summary of read 19 (cluster 3,
  context 2) had already been offered when read 38's record arrived, so the
  order was right, but the checker saw the two side by side. With 512
  contexts or 64 a freed context comes back only after the others, and SMEM
  jobs never hold records, so neither met it.
- Fixed: the top level tells the cluster a cycle after the result writer has
  taken a summary, and the context is freed only then. The top-level
  checker now also asserts that no record of a context leaves its cluster
  while its summary is on its way; on the old RTL it fails both tests. Both
  tests pass, and the context bench's `test-ctx-summary-taken` takes
  summaries up to 300 cycles late and checks that no context sends anything
  before its summary is taken.

### Lookups for other ports wait behind a held port, SMEM mix (test-top-port-hold-smem)

- Stimulus: `make test-top-port-hold-smem` (seed 112, model seed 960), the
  same sizes and genome, eight SMEM batches of 24 reads at minimum length 19
  on four rings. Port 2's ARREADY is held low from cycle 14,557 for 5,000
  cycles.
- Expected: the window from cycle 15,556 starts with 41 reads in flight on
  ports 0, 1 and 3 (16, 9 and 16), so port 1 should take some reads in it.
- Seen: port 1 takes none, ports 0 and 3 take 5 and 12. From cycle 16,056 to
  the end of the hold no port takes a read. Before the hold every port took
  21 to 29 reads a window. After it every port resumes, and every record,
  completion and counter is right.
- Fixed: see the full-size case below. With port 2 held, ports 0, 1 and 3
  took 230, 160 and 171 reads during the hold, and the test passes.

### The same at full size (test-top-port-hold-smem-full)

- Stimulus: `make test-top-port-hold-smem-full` (full size, model seed 407),
  port 3's ARREADY held low from cycle 37,921 for 5,000 cycles.
- Expected: the window from cycle 38,420 starts with 62 reads in flight on
  ports 0, 1 and 2, so each of them should take some reads in it.
- Seen: the first window of the hold still takes 47, 57 and 53 reads on
  ports 0 to 2, and from cycle 38,420 to the end of the hold no port takes a
  read. This test passed on the RTL before the pick-time reservations, where
  the collapse came one window later. After the hold every port resumes,
  and every record, completion and counter is right. The design review
  (rows P8 and P9) gives the causes.
- Fixed: every issue structure between the requesters and the port queues now
  keeps a place for each context or walk and is picked per port. During the
  hold, ports 0, 1 and 2 took 153, 141 and 148 reads, and the test passes.


### Lookups for other ports wait behind a held port (test-top-port-hold-locate)

- Stimulus: `make test-top-port-hold-locate` (seed 111, model seed 20), small
  sizes with 64 contexts and 64 walk slots a cluster and 8 IDs a port, a
  400 kb genome, four rings with two batches of 24 reads each (three locate
  batches of repeat reads at cap 16 for every SMEM batch). Port 0's ARREADY
  is held low from cycle 14,447 for 5,000 cycles.
- Expected: the architecture document ("Cluster") says that a read for a busy
  port never holds up the reads for the other ports. The window from cycle
  15,446 starts with 24 reads in flight on ports 1 to 3 (16, 3 and 5), each of
  which frees a context or walk within 400 cycles, so ports 2 and 3 should
  each take some reads in that window.
- Seen: port 1 takes 11 reads in that window and ports 2 and 3 none, with
  ARVALID low all the time. From cycle 16,446 to the end of the hold no port
  takes a read and none has a read in flight, while port 0 holds ARVALID
  high. In the four windows before the hold the ports took 18 to 30 reads
  each. Once the hold ends every port resumes, and every record, completion
  and counter is right.
- Now: the test passes on the RTL with the pick-time reservations, the step
  age limit and the turn rule, by its rule of one read a window for each
  port whose reads are pending. The weakness behind it is still open (design
  review rows P8 and P9).

### Locate rate below target (test-top-perf-locate)

- Stimulus: full size, 4 Mb genome, fixed 300-cycle DRAM latency, every host
  channel always ready; 64 locate batches of 32 reads drawn from planted
  repeats (first 12-mer occurring 16 or more times), minimum length 19,
  cap 100, s = 5, posted on all 16 rings. The rate is taken from counter 7
  over 50,000 cycles that start 100,000 cycles after the doorbells.
- Expected: at least 0.12 located positions per cycle.
- Seen before: 0.1189 positions per cycle, 24.5 DRAM reads a position, cache hit
  rate 0.086, 117,596 direct reads of 146,068 DRAM reads in the window, and
  0.72 to 0.74 DRAM reads per cycle per port. Every record matches the model
  and the text. The release before the locate-path change gave 0.092 and
  29.7 reads a position. The same mix on the build before kn_occ's port-room
  pick gave 0.1212, so the figure moves by about 2% with small changes of
  the lookup path. The architecture document, "Budgets", traces where a walk
  step waits.
- Now: 0.1206 positions per cycle on the RTL of this release, 23.9 DRAM
  reads a position. Since the 0.1189 run only the walk engine's output valid
  register copy and the result writer's RAM tables changed. The
  margin is thin, as the README's known issues say.

### SMEM bucket read rate below target (test-top-perf-smem)

On a 200 kb genome the ports gave 0.54 bucket reads per cycle. The run now
uses a 4 Mb genome, as the targets are defined on random reads, and takes
its figures from the engine's counters. The cause of the low rate was
head-of-line blocking between each cluster's single line-read stream and the
four ports; with one queue per cluster and port the run gives 0.83 to 0.86
bucket reads per cycle per port and 3.13 extension steps per cycle. The
200 kb run is kept as test-top-perf-smem-200k, where most reads hit the
caches, and its port rate (0.55) is a listed known failure.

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
