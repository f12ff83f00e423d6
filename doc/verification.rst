Top-level verification
======================

The top-level testbench in ``dv/tb/`` drives ``kn_top`` through its five
interfaces only and takes every expected value from the C reference model
over DPI-C. It was written from the interface specification and the port list
of ``kn_top``, without reading the unit RTL. Each test is one SystemVerilog
task in ``tb_tests.svh``, selected by ``+test=NAME``, and ``dv/tb/top.mk`` gives
it a name of the form ``test-top-<what>`` and a fixed seed. The engine starts
from the simulator's random two-state state for ``kn_top``, with every bound
checker of the shipped build on.

Testbench
---------

The bus models and the scoreboard sit around the engine as follows:

=================== ==============================================================
Part                What it does
=================== ==============================================================
``tb_axil``         AXI4-Lite master. Register reads and writes with a check of the
                    response code, random gaps and random BREADY/RREADY
``tb_host_mem``     Host memory, a sparse AXI4 slave of 32-byte beats. It holds the
                    rings, descriptors, reads, length tables, result areas and
                    completion rings. Random ready and valid timing, responses
                    reordered across IDs and kept in order within one ID, bursts
                    of 1 to 16 beats, SLVERR on chosen byte ranges of reads or
                    writes. It refuses a write outside every live result area and
                    completion ring, and a byte written twice
``tb_dram``         One per DRAM port. Serves the model's index image a 64-byte
                    line per read, with 200 to 400 cycles of random latency, returns
                    reordered across IDs and in order within an ID, and SLVERR on
                    chosen lines. ``dram_fixed_latency`` gives exactly 300 cycles for
                    the performance runs. Two options shape the traffic: one
                    port's ARREADY can be held low on a share of cycles, and R
                    can be gated so that every port returns only in the open
                    part of a common period
``tb_axi_chk.sv``   Protocol checkers on all five interfaces (below)
``tb_env.svh``      Setup, batch posting, the scoreboard and the cycle watchdog
=================== ==============================================================

After a batch is posted, the scoreboard polls ``CPL_PROD`` of every ring with
open batches. When it advances, the completion record must already be in host
memory, must name the next sequence number of that ring (completions of a
ring come in descriptor order), and must match the model's record. Then every
summary entry of the batch is compared with the model. The record stream is
split per read by its read index, and each read's records must equal the
model's list in order, with each SMEM record's positions in the slots right
after it. Besides the model's answer, every OK position is checked against
the indexed text itself: the read's bases from match start to match end must
stand at its suffix-array value and, without BOUNDARY, at the reported
contig, offset and strand (reverse complement on the reverse strand), with
the contig found by the testbench's own search of the table the engine
holds. A BOUNDARY position must really cross a contig start or the end of
the forward strand. A completion raises ``irq`` and the ring's ``IRQ_STATUS`` bit. The
host then writes ``CPL_CONS``, unless a test holds it back.

Reads whose outcome an injected fault decides are judged by the rules of the
specification, not by the model. For a count read we follow the search path
with the model's ``kn_model_extend`` and the 12-mer table image, and a read
whose path touches a failing line must end with MEM_ERROR and an empty
interval. For an SMEM read the testbench runs the search itself, as the
specification describes it (12-mer start rule, list of 64, anchor loop), with
the model's extension arithmetic. A read whose search reads a failing bucket
or 12-mer line must end with MEM_ERROR, with its records a prefix of the
model's and its summary counting them. The other reads must match the model,
and for those the testbench also checks that its own search finds the
model's SMEM and step counts, so that the search copy cannot drift. Two cases
may end either way: a fragment shorter than the minimum length, because the
model does not search it and the specification does not say whether the
engine does, and a read that overflows the list. Every read with status OK
must have exactly the model's records. A read whose length or bases came in a failed host burst must end
with HOST_ERROR. A read whose failed burst held only bytes past its length may
end either way.

The watchdog is a cycle count. A test fails when the testbench waits on the
engine and no host or DRAM transfer happens for 40,000 cycles (``+stall=N``)
plus 25 cycles for every step of the longest read in the open batches, or
when the test passes its cycle limit (``+max_cycles=N``). Register polling
does not count as progress. The step allowance is there because a read whose
buckets stay in the cache searches without any transfer. The specification
allows about a million cycles for its worst read of about 41,000 steps, which
gives the 25 cycles. The steps of a read come from the model
(``kn_model_expect_steps``), so an ordinary count read adds at most 7,700
cycles, and the read of 320 A in ``test-top-smem-list`` raises the limit to
about 1.07 million cycles.

Protocol checks
~~~~~~~~~~~~~~~

=============================== ==================================================
Check                           Interfaces
=============================== ==================================================
VALID held and payload stable   Every channel of all five interfaces, both
until READY                     directions
No VALID or READY in reset      Every engine output, from the second cycle of
                                reset. ``+strict_reset`` includes the first
                                cycle, which the specification requires
Host attributes                 ARSIZE and AWSIZE 5, INCR, cache 0011, prot 000,
                                single-beat writes, bursts of at most 16 beats,
                                32-byte aligned, no burst across 4 KB, WLAST on
                                the last beat
DRAM attributes                 ARLEN 0, ARSIZE 6, INCR, 64-byte aligned, at most
                                two reads open per ARID and 512 per port, RLAST
No response without a request   Host B and R per ID, DRAM R per ID, AXI-Lite B and R
=============================== ==================================================

Tests
-----

The CI tests use a 20 to 50 kb genome. Most run at small sizes (4 contexts,
8 IDs per port, 2 MSHRs, 8 epochs, 4 walk slots) to reach full queues and ID
and MSHR exhaustion. The ``-full`` tests use the default sizes. Each takes 3
to about 200 s in the simulator, and with the unit tests the whole ``make
test`` runs in about six minutes on eight cores.

=============================== =======================================================
Test                            What it covers
=============================== =======================================================
test-top-single                 One read; ID, VERSION, PARAM0/1, STATUS, an unlisted
                                address; completion with the interrupt masked, then
                                unmasked and cleared
test-top-single-full            The same at full size
test-top-batch-sizes            Batches of 1, 16 and 256 reads, in both orders
test-top-full-batch             One 4,096-read count batch on a 20 kb genome
test-top-full-batch-full        One 4,096-read count batch at full size
test-top-rings                  All 16 rings, two batches each with one doorbell for
                                both, random order; then one more batch per ring
test-top-lengths                Lengths 1, 11, 12, 13 and 320 from both strands and
                                random bases, and short fixed patterns
test-top-length-error           Lengths 0, 321, 400 and 65535 among valid ones
                                (design review R7); LENGTH_ERROR as first error code
test-top-n-lower                N, 'R', '.' and 0x00 at the start, middle and end of
                                patterns; lowercase reads; the model's mixed batch
test-top-sentinel               Prefixes of the indexed text and their reverse
                                complements, whose intervals hold PRIMARY
test-top-bucket-edge            Reads whose steps count at bucket offsets 0 and 127
test-top-backpressure           Host channels ready 20 to 30% of cycles, responses
                                delayed up to 200 cycles, DRAM ARREADY 25% and RVALID
                                30%
test-top-random-s1/-s2          Random count batches on four rings
test-top-random-full            The same at full size
test-top-err-bucket             SLVERR on a bucket line: MEM_ERROR for exactly the
                                reads that reach it, error code and interrupt, then a
                                rerun (the line is never cached)
test-top-err-kmer               SLVERR on a 12-mer line
test-top-err-length             SLVERR on a length-table beat: HOST_ERROR
test-top-err-read-data          SLVERR on read data of three reads: HOST_ERROR
test-top-err-result-write       SLVERR on a summary write: WRITE_ERROR, error code and
                                interrupt, then a clean batch
test-top-err-desc               SLVERR on a descriptor while a 256-read batch runs,
                                and one more descriptor behind it with the same
                                doorbell. The running batch completes ABORTED with
                                some reads finished and the rest ABORTED, the
                                failed one and the one behind it complete
                                RING_FAULT with zero counts and nothing fetched or
                                written (or the one behind gets no record when its
                                fetch was never issued). FAULT, RING_FAULT as first
                                error code, error interrupt; then disable, CLEAR,
                                reprogram, run again
test-top-desc-fault             Twenty faulty descriptors, one rule each: DESC_FAULT,
                                nothing fetched, nothing written
test-top-reset                  Reset in mid-traffic with the bus models reset too
                                (design review R9), a register read and write in the
                                first cycle after reset, reset values, a 256-read batch
                                after it, and a reset while idle
test-top-reset-strict           The same with the first cycle of reset checked
test-top-index-regs             Index, contig and ring registers refused with SLVERR
                                while busy; index rewritten while idle; a second index,
                                then the first again (design review R8)
test-top-cpl-credit             Ring 0 with two completion slots whose host reads no
                                completions, while ring 1 completes ten batches; then
                                ring 0's host catches up
test-top-cpl-write-error        SLVERR on a completion write: CPL_PROD holds, FAULT,
                                RING_FAULT, error interrupt, no later record
test-top-smem                   SMEM batches at minimum lengths 1, 19 and 25, one from
                                planted repeats
test-top-smem-r4                Reads built for design review R4
test-top-smem-list              A read of 200 A that overflows the interval list, a
                                read ending in 100 A and an ordinary one; then a
                                read of 320 A, the longest search there is (41,093
                                steps, about 0.9 million cycles without a transfer)
test-top-smem-full              SMEM batches at full size
test-top-locate                 Locate at caps 20 and 200
test-top-locate-cap             s = cap - 1, cap, cap + 1 and 2 cap + 1 (design
                                review R5)
test-top-locate-caps            Cap 1, cap 1,023 with a row step above 1, and a cap
                                equal to an SMEM's size
test-top-locate-overflow        A result area that runs out in the middle of the
                                SMEMs (design review R2)
test-top-locate-err-sample      SLVERR on sample lines: MEM_ERROR in those positions
                                and only there
test-top-locate-sentinel        SMEM intervals that hold PRIMARY and a walk that
                                reaches PRIMARY after steps
test-top-locate-shift0/7        SAMPLE_SHIFT 0 and 7
test-top-locate-palindrome      Planted reverse-complement palindromes, located on
                                both strands at one coordinate
test-top-locate-boundary        Seeds across contig starts and the end of the
                                forward strand, flagged BOUNDARY
test-top-locate-contigs         Contigs of every length from 1 to 140, seeds that
                                fill a contig exactly, the first and last contig
test-top-locate-sample-edge     Samples across a 64-byte line, ending a 4 KB page
                                and across a page (design review R6); ``-high``
                                with the index at high addresses
test-top-locate-contig-         A full table of 16,384 contigs, then the genome's
reload                          own table over the stale entries, then one contig
                                (design review S5)
test-top-locate-abort           A ring aborted with locate epochs open; ``-full`` at
                                full size
test-top-locate-dram-error      SLVERR on search and walk bucket lines, a sample
                                line and a 12-mer line with many epochs open;
                                ``-full`` at full size
test-top-locate-reset           Reset after 40 sample reads, a register access in
                                the first cycle after it, then locate again
test-top-locate-random-s1/s2    Random locate batches with host backpressure, DRAM
                                reordering and SLVERR (s1); ``-full`` at full size
test-top-locate-one-port        Repeat seeds whose walks lean on one DRAM port, at
                                8 IDs a port, 2 MSHRs, 128 walk slots a cluster
                                and 64 cache lines (design review L1), then again
                                with DRAM returns in bursts. Fails without a
                                direct read
test-top-locate-meet            Seeds of s 128 or more located at every row, so
                                walks of adjacent rows read one line in one step
                                on both walk lanes (design review L3); ``-full``
                                at full size
test-top-locate-walks-full      A burst of large SMEMs fills the walk slots of
                                the clusters that take it, then more locate work
                                is handed out (design review L4)
test-top-locate-rready          DRAM returns gated into bursts while one read's
                                walks spread over many lines in one cluster.
                                Fails if the engine never holds RREADY low
test-top-counters               Every counter against what the testbench saw over
                                count, SMEM and locate phases, COUNTER_CLEAR idle
                                and under traffic, LO then HI while running;
                                ``-full`` at full size
test-top-abort                  Rings 0 to 2 run 14 batches each, small count and SMEM
                                batches with one 256-read count and one 48-read SMEM
                                batch. Ring 1 is aborted (ENABLE kept set) once its
                                large count batch has written 24 summaries. Described
                                below
test-top-abort-full             The same at full size, with up to 128 epochs open
test-top-dram-error-load        SLVERR on three bucket lines and a 12-mer line while
                                four rings run eight batches each, count on rings 0
                                and 1 and SMEM on rings 2 and 3. Every batch
                                completes, the reads are judged as above, rings with
                                a MEM_ERROR read show it as first error code with the
                                error interrupt and the others stay clean, ENGINE_IDLE
                                returns, and the large batches run again without
                                errors
test-top-dram-error-load-full   The same at full size
test-top-cover-epochs           Batches on all 16 rings while every DRAM return is
                                held, until every epoch is open. Ring 5 is aborted
                                then, and in a second round the 12-mer line of the
                                first read of each count batch fails. Fails unless
                                more than half of the epochs are open at the abort
                                and at the first MEM_ERROR summary (cover points
                                abort_many_epochs and dram_error_many_epochs)
test-top-cover-epochs-full      The same at full size
test-top-cover-format           A reserved bit set in one bucket line: FORMAT_ERROR
                                and an empty interval for exactly the count reads
                                whose path reads that line, the model's summary for
                                the others, first error code and error interrupt,
                                then the same reads on the clean line (the
                                FORMAT_ERROR bin of status_cg)
test-top-cover-stall            Count batches with length errors, SMEM batches and
                                locate batches with repeat seeds on all 16 rings.
                                Host channels ready on 10 to 20% of cycles and
                                answering after up to 200, host reads unanswered
                                for the first 10,000 cycles, result writes held for
                                the first 20,000 and their responses for the next
                                20,000. DRAM ARREADY 20%, returns gated to 300
                                cycles in 2,000 for the first 50,000, then ARREADY
                                low for 10,000 (fifo_full_each, all_mshrs_taken,
                                all_ids_taken, walk_two_lf_steps)
test-top-cover-stall-full       The same at full size
=============================== =======================================================

Abort checks
~~~~~~~~~~~~

When ABORT is written, every batch of the ring that has not completed may
complete ABORTED or, if its completion was already on its way, OK. The test
then checks these rules of the specification:

- completions keep descriptor order, and once one batch completes ABORTED
  every later one does too,
- a read of an ABORTED batch has either the model's result or status ABORTED,
  and only the status byte of an ABORTED summary is compared,
- the large batch completes ABORTED with both finished and aborted reads,
- ABORT_DONE comes with BUSY, FAULT and the error code clear, ABORT reading 0
  and the ring's error interrupt,
- at ABORT_DONE, CPL_PROD equals CONS, and the descriptors past CONS have no
  completion record, and their reads and result areas are never touched,
- a doorbell after the abort, with ENABLE still set, fetches nothing in 3,000
  cycles,
- the other rings' batches match the model and their STATUS stays clear, and
- after disable, CLEAR and reprogramming, ring 1 runs a count and an SMEM
  batch correctly.

Ring 3 then covers completion credit. With two completion slots and a host
that writes no ``CPL_CONS``, it holds one unread completion and one open
256-read batch when the abort comes. That batch must complete into the last
slot, CONS must stay at 2, and returning the credit after ABORT_DONE must not
restart the fetch. After CLEAR the ring is aborted once more with both
completion slots full and no batch open, so ABORT_DONE must come without any
new completion record. A final batch checks that the ring recovers.

The tests cannot tell when the contexts of an aborted ring stop, so they do
not check that contexts stop at their next event rather than run their reads
to the end. Only the observable rules above are checked.

Locate path under load
~~~~~~~~~~~~~~~~~~~~~~

These tests build traffic that the random locate runs rarely reach: many walks
on one bucket line, one port or one cluster. Every record is still checked by
the scoreboard against the model and the text, and a hang is caught by the
watchdog. The seeds are picked by the testbench before posting, from the
model's index. It searches the forward strand for 20-base seeds that occur
often (the 12-mer table filters first), and walks each seed's located rows
with the model's LF, all walks stepping together, to see which lines and ports
they read. The port of a line is the XOR of its line address's 2-bit groups,
as the engine picks it (document "Kennet-FMI architecture", section
"Cluster").

``test-top-locate-one-port`` takes every seed occurring 16 times or more,
finds the port that one seed's walk lookups lean on most, and posts the eight
seeds that lean most on that port, each once in a batch on each of four rings
at cap 32. The cap lets four SMEMs walk at once in a cluster of 128 walk
slots, so that walks of different seeds compete for the one MSHR of a bank.
The same batches then run a second time with the DRAM returns gated to 200
cycles in every 1,000, so that RREADY can fall while the port queues hold
direct reads. In ``make test-top-locate-one-port`` (seed 91) the first seed
puts 390 of its 426 LF lookups on port 1, with up to 27 walks on one line.
Walks of one seed share their lines, so most lookups hit the cache (17,627 of
24,224 with 64 lines), and the DRAM reads gather on that port only a little
(689, 705, 615 and 320 on ports 0 to 3, with 966 direct reads). In the gated
round port 1 takes 828 of 2,510 DRAM reads, 1,152 reads go direct, and RREADY
is low on 37 cycles (21 of them on port 1). Every position is right and
nothing hangs on this RTL.

``test-top-locate-meet`` locates up to four seeds of s 128 or more at every
row, once on each of two rings, so that two SMEMs also walk the same rows. The
cover line gives the walk steps at which two or more walks read one line (291
in ``make test-top-locate-meet``, seed 92, with up to 85 walks on one line).

``test-top-locate-walks-full`` runs at the small sizes, where a cluster has
four walk slots. A batch of two seeds of s 128 or more at cap 64 is posted
first, and once its summaries are written (so its locate work has been handed
out), two batches of twelve ordinary reads at cap 6 are posted on two other
rings. The test fails when fewer than 32 of the burst's record slots are still
unwritten at that point, because the later work would then not meet full walk
slots. It prints how long each batch took from its doorbell. The order in
which batches of different rings complete is free, so the times are not
checked. In ``make test-top-locate-walks-full`` (seed 94) on the RTL of this
release the burst completed 92,685 cycles after its doorbell and the two later
batches 124,083 and 101,939 cycles after theirs, so the later work finished
after the burst.

``test-top-locate-rready`` sets 64 contexts and 64 walk slots a cluster and
gates the DRAM returns to 200 cycles in every 1,000, with ARREADY and RVALID
always high otherwise. A single read of four bases (s in the hundreds) at cap
64 puts 64 walks in one cluster, and they spread over many lines after a few
steps. The returns held during the closed part come back on all four ports at
once, to that one cluster. A batch of four such reads follows. The test prints
the cycles with RVALID high and RREADY low on each port and fails if there are
none. ``make test-top-locate-rready`` (seed 95) gave 607 such cycles (221,
118, 146 and 122 on ports 0 to 3).

Long runs
~~~~~~~~~

The performance runs take two to seven minutes each. They join ``make test``
only with ``TOP_LONG=1``, and ``make test-top-long`` runs them alone. Each
posts batches on all 16 rings at full size against a fixed 300-cycle DRAM
latency on a 4 Mb genome, whose buckets are many times the 256 KB of cache
in the engine, so bucket reads are random. Every figure comes from the
engine's own counters over a window: DRAM reads from counter 5, split per
port by the ports' AR counts, extension steps from counter 2, and positions
from counter 7. The window is 30,000 cycles from 20,000 cycles after the
doorbells, and 50,000 cycles from 100,000 for locate. The port figure counts
bucket reads only, since counting 12-mer and sample reads would make the
target easier. At the end of each run counter 5 must equal the ports' total,
counter 2 must equal the model's steps (count) or be at least the model's
(SMEM and locate, where the engine may also search short fragments and
counts the steps of failed reads), and counter 7 must equal the OK positions
written. A run fails below its target, when a counter it needs reads zero,
and when the work runs out before the window ends.

============================ =======================================================
Test                         What it measures
============================ =======================================================
test-top-perf-count          Count jobs: bucket reads per port and extension steps
                             per cycle (count-workload figures, no target)
test-top-perf-smem           SMEM jobs, 64 batches of 64 reads at minimum length
                             19: bucket reads per cycle per port (target 0.75) and
                             extension steps per cycle (target 1.5)
test-top-perf-smem-200k      The same on a 200 kb genome that mostly fits in the
                             caches (a second figure, not the requirement's case)
test-top-perf-locate         Locate jobs on reads drawn from planted repeats
                             (first 12-mer occurring 16 or more times), 64
                             batches of 32 reads, cap 100, minimum length 19,
                             s = 5: positions per cycle (target 0.12), with the
                             cache hit rate, DRAM reads per position and direct
                             reads beside it, and per position the lookups,
                             direct reads and sample reads
test-top-perf-smem-ar10      The SMEM run with port 0's ARREADY low on a random
                             10% of cycles (design review T7)
test-top-perf-locate-ar10    The locate run with port 0's ARREADY low on a random
                             10% of cycles (design review T7)
============================ =======================================================

The two ``-ar10`` runs use the same seeds, and so the same genome and
batches, as the runs without the hold. The requirement's DRAM model has no AR
backpressure, so their figures are measurements and no target is checked.
They fail only when a figure cannot be measured or when the hold never
happened in the window.

``make probe-locate`` and ``make probe-smem`` repeat the locate and SMEM runs
with the path probes of ``dv/tb/tb_probe.sv`` bound in (``+define+KN_PROBE``)
and print the probe's figures after the run's own. They are outside CI and
judge nothing: the run's result stays that of the performance test. The
architecture document's "Budgets" section explains the figures.

Cover points
------------

Every test prints ``cover:`` lines at its end. The directed tests also check
that their corner was reached and fail otherwise.

============================================ =========================================
Cover point                                  Where it is checked
============================================ =========================================
A DRAM ARID with two reads open              every test (count printed)
Most DRAM reads open on one port             every test (count printed)
Engine holds DRAM RREADY low with RVALID     every test (count printed)
Engine holds host RREADY or BREADY low       every test (count printed)
A host read burst that ends on a 4 KB line   every test (count printed)
An interval holding PRIMARY                  test-top-sentinel (fails if none)
Steps at bucket offsets 0 and 127            test-top-bucket-edge (fails if none)
MEM_ERROR, HOST_ERROR reads                  error tests (fail if none)
Reset with host and DRAM traffic in flight   test-top-reset
SMEM with s at and around the cap            test-top-locate-cap (fails if s < 5)
More than half of the epochs open at an      test-top-cover-epochs (fails if not)
abort and at a MEM_ERROR summary
FORMAT_ERROR reads                           test-top-cover-format (fails if none)
============================================ =========================================

The open epochs are counted from the registers. A ring takes an epoch for
every descriptor it fetches and frees it with the completion, so the epochs
open are ``CONS - CPL_PROD`` summed over the rings. In
``test-top-cover-epochs`` the count for the MEM_ERROR summary is read right
after the testbench first finds such a summary in host memory, a few hundred
cycles after it was written, while more batches wait to be fetched than
there are epochs.

In ``make test-top-cover-epochs`` (seed 101) all 8 epochs were open at the
abort and when the first MEM_ERROR summary was seen, and 34 reads ended with
MEM_ERROR. ``make test-top-cover-epochs-full`` (seed 102) gave 128 of 128 at
both points and 117 MEM_ERROR reads. In ``make test-top-cover-format`` (seed
103) 3 of the 48 reads read the damaged line and ended with FORMAT_ERROR.
In ``make test-top-cover-stall`` (seed 104) up to 16 DRAM reads were open on
one port, which is both reads of each of its 8 IDs, and the engine held host
RREADY low on 194,989 cycles. The test judges every record but checks none of
these corners itself, because no port of the engine shows a full FIFO or a
full set of MSHRs.

Formal proofs
-------------

``make formal`` proves, at small sizes, the properties that random simulation
is most likely to miss: order, exclusive ownership of an ID, an epoch or a
queue place, nothing lost or duplicated, and progress within a stated number
of cycles. Each proof has a harness in ``dv/formal/`` that instantiates the
module, drives its inputs only as its interface contract allows, and states
the properties as immediate assertions. The same properties are written again
as concurrent assertions in ``rtl/chk/kn_*_props.sv``, which are bound to every
instance in simulation, so each one is also checked in every test that builds
the module. Most harnesses use ports only. Where a property is about a count
or a bit that never reaches a port, the harness reads it by its name in the
RTL, the same name that its bound checker uses: the cache bank's MSHR view and
data-stage decision (``mshr_valid``, ``mshr_keys``, ``p2_merge``,
``p2_allocate``, ``p2_direct``, ``p2_walk``, ``p2_slot_reg``), the result
writer's ``settled`` and ``retire_fire``, the request path's per-port
``used_reg`` and ``entries_reg`` with ``head_take``, ``kmer_go`` and
``sample_go``, and one stage register of the occurrence lane for a cover.

The proofs run in parallel, ``FORMAL_JOBS`` at a time (4 by default, and one a
core in CI), each under a limit of ``FORMAL_TIMEOUT`` seconds (900). A proof
passes only when the solver proves every assertion. A counterexample, an
undecided or timed-out proof, and an elaboration error fail ``make formal``,
except a counterexample of a proof listed in ``dv/formal/known_failures.txt``,
which counts as known. A full proof uses property-directed reachability
(``abc pdr``) or k-induction (``smtbmc``). A bounded proof (``abc bmc3``)
checks every state reachable within its depth in cycles from reset and
nothing beyond.

A bounded proof holds only for what happens within its depth, so every
bounded proof has a cover task of the same harness and the same depth
(``<proof>-cover``). Its cover statements name the unit's key events, such as
a result, a completion record or a released epoch, and the task fails unless
every one of them is reached within the depth. A proof whose covers are not
all reached therefore fails ``make formal``, even when its assertions hold.
The summary at the end of ``make formal`` lists, for each cover, the first
cycle at which it can be reached, counting the reset cycle as cycle 0.

Every harness holds reset in the first cycle and starts all other state
from arbitrary values. A register that only loads itself stands for a free
constant, such as the cluster and tag of the request a proof follows.

Library
~~~~~~~

The FIFO and skid buffer proofs keep a shadow copy of every entry by
sequence number. Inputs hold their offer until it is taken, and nothing else
is assumed; the library proofs also let reset come back at any time.

============== ============================================================
Proof          Properties
============== ============================================================
fifo-flops-3,  ``kn_fifo`` in flops, 4 bits wide, 3 and 4 deep: ``count``
fifo-flops-4   equals pushes minus pops and never exceeds the depth; every
               pop returns the oldest entry not yet popped, unchanged;
               ``m_valid`` is high whenever an entry is held; ``s_ready``
               is high exactly when the FIFO is not full, from the second
               cycle after reset
fifo-ram       ``kn_fifo`` over a RAM (1,366 bits wide, 4 deep), checked on
               the low 4 bits because every bit takes the same path: the
               same properties
fifo-ram-head  The same FIFO 3 deep, the size at which the head buffer
               once ran dry for a cycle (see below)
skid           ``kn_skid``: at most two entries, order and data as above,
               ``m_valid`` exactly when an entry is held, ``s_ready`` exactly
               when fewer than two are held
rr-arb-3,      ``kn_rr_arb`` with 3 and 4 requesters: the grant is one-hot
rr-arb-4       and requested, some request is granted whenever one is
               present, ``grant_index`` names the grant, and a requester that
               keeps its request sees at most N-1 grants taken by others
               before its own
============== ============================================================

Units
~~~~~

================ ==========================================================
Proof            Properties
================ ==========================================================
mport            ``kn_mport`` with 2 clusters and 2 IDs. AR is one aligned
                 64-byte beat of an ID below ``PORT_IDS``, and no ID is
                 issued while two of its reads are open. Requests leave on
                 AR in the order taken, with their own line. The one
                 request that uses a given tag is answered exactly once,
                 after its beat, at its own cluster, with its beat's data and
                 error. With ``busy`` low, nothing is inside the port. A
                 request taken is offered on AR within 2 cycles, and a beat
                 taken is offered to its cluster within 4 cycles unless
                 another response is offered
ret-order        ``kn_ret`` with 1 cluster, 2 contexts and 4 epochs on rings
                 0 and 1. A completion record (a write into the ring's
                 completion area) is written only for an epoch that was set
                 up, whose reads have all sent their summaries and whose
                 result writes have all been acknowledged, only when no
                 older epoch of its ring is still without its record, and
                 only after the ring's previous record was acknowledged. It
                 carries the descriptor's sequence number, and its OK and
                 other read counts add up to the batch's reads. Result
                 writes belong to a set-up epoch that has no record yet.
                 ``CPL_PROD`` counts every acknowledged record exactly once,
                 within 4 cycles. The settled bit of an open, set-up epoch
                 equals the test it replaced (reads plus reserved slots equal
                 data responses plus dropped positions) whenever nothing is
                 in flight for the epoch, that is no response in the last 4
                 cycles and no setup in the last 5, and a settled bit is
                 never high while the test fails
occ-lookup       ``kn_occ`` with 4 contexts. Each lookup belongs to an open
                 step or LF request and each half of a step is looked up at
                 most once; a one-bucket step uses half 1 and an LF request
                 uses half 1 of its walk slot. The result properties (one
                 result per request, on its parity lane, after its lookups
                 were answered) are stated here too, but no result is
                 reachable within the depth, so they are proved on the
                 lane instead. With ``busy`` low, nothing was in flight a
                 cycle before
occ-lane         ``kn_occ_lane`` with 4 contexts, with its update stages.
                 Every step written into the lane's table gets exactly one
                 result, only after each line it owes came back (half 1 for
                 one bucket, both halves for two), on the lane's parity,
                 with MEM_ERROR or FORMAT_ERROR when a line had an error,
                 and no later than 8 cycles after its last line. Every LF
                 step gets exactly one result no later than 5 cycles after
                 its line, and a paired one leaves its partner's result
                 beside it, for the partner walk of the other lane
occ-lane data    The same harness, task ``data`` (not in ``make formal``,
                 see below): the LF row equals C(c) plus the bucket's
                 count of c plus the rows 0 to the offset that hold c,
                 leaving out the ``PRIMARY`` row, where c is the symbol at
                 the offset, both for the walk and for its partner, and is
                 zero with the status of a line with an error
occ-update       ``kn_occ_update``, a full proof. Each joined step leaves
                 exactly 3 cycles later with its context and error. Its size
                 and new start equal the plain 40-bit sums, and so does the
                 opposite start where it adds at most one size (symbols G
                 and T); a failed step returns zero
creq-places      ``kn_cluster_req`` with 4-place queues. Each port's count
                 of entries plus reservations stays within 0 and the depth,
                 and the queue's entries never exceed it, so no queue
                 overflows. The count equals, exactly, the picks reported on
                 ``rsv_count`` and not yet given back or used, plus the cache
                 reads waiting, plus the reads in the queue, so every pick is
                 counted once and leaves once, by a release or by its read.
                 Bit m of ``port_room`` is high exactly when the count plus m
                 places stays within the depth less one
walk-bank        ``kn_loc_walk_bank`` with 4 slots. A walk never has a
                 second LF step or sample read out while one is unanswered.
                 Walks in flight never outnumber the slots, so no slot is
                 freed twice. The one walk started with a given record slot
                 ends exactly once, with its epoch and read. With ``busy``
                 low no walk is open and nothing is out
ocache-bank      ``kn_ocache_bank`` 0 with 16 lines, 2 MSHRs, ``RESERVE`` 1
                 and 8 requester slots. No two valid MSHRs hold one line,
                 and each MSHR sends one line read, for its own line. A
                 search miss allocates only with more than ``RESERVE`` MSHRs
                 free, and a miss goes direct only when it may take none.
                 Every merge and allocation is for a slot with a lookup
                 open, and every hit, target and direct read answers a slot
                 that waits for exactly that answer, on its own lane; a
                 target carries the data of its own line. Every lookup
                 brings a place on its line's port, and no release or line
                 read finds no place held there. With ``busy`` low, no slot
                 waited, no place was held and no MSHR read was out a cycle
                 before
================ ==========================================================

The unit harnesses assume the following of their inputs, as the
architecture document gives each interface:

- ``kn_mport``: requests hold with their line and tag until taken; the DRAM
  slave answers only open reads, oldest first per ID, and holds R until it is
  taken. To keep the proof small, lines and tags take four values each; the
  port carries both without looking at them.
- ``kn_ret``: count jobs only, with status OK, up to three reads and a result
  area of at least 64 bytes below the completion rings; each read sends one
  summary after its epoch's setup, from the cluster or the read decoder;
  write responses come only for writes made and without error; the host
  steps ``CPL_CONS`` toward ``CPL_PROD``. No record, position, abort, clear
  or write error is driven, so the settled bits are proved against reads and
  responses only; reserved slots and dropped positions are followed by the
  bound checker of ``kn_ret_epoch`` in simulation.
- ``kn_occ``: each context has one step and each walk one LF request in
  flight, requests hold until taken, the index registers do not change, and
  the cache answers every lookup once, in any order, on the lane of the
  requester's parity, with free data and error. ``port_room`` is free but
  for its shape (room for m places means room for fewer).
- ``kn_occ_lane``: a table entry is written only while it is free, and a
  pair names a partner walk that has no partner result owed; the cache
  returns each line that an entry owes once, in any order, from the cycle
  after the write, with free data and error, and the ``PRIMARY`` row of a
  bucket that holds it carries code 0. ``PRIMARY`` and C are free
  constants.
- ``kn_occ_update``: every input is free in every cycle.
- ``kn_cluster_req``: the harness picks up to three places a port a cycle
  while ``port_room``, read at the picks of the cycle before plus the new
  ones, allows them, and reports them a cycle later, as ``kn_occ`` does. A
  release or a new cache read spends a pick held on its port; offers hold
  until taken. Lines take four values, one a port.
- ``kn_loc_walk_bank``: new walks hold until taken; each LF step and sample
  read is answered once, after at least a cycle, with free data and status;
  the index registers do not change; record slots, reads and epochs take
  four values each; no ring is dropped.
- ``kn_ocache_bank``: a lookup names a line of its bank, and a slot offers a
  new lookup only when its last one has been answered (the next-pointer RAM
  has one entry per slot); a line return names an MSHR of the bank whose read
  is out, once, after the read, and carries the line address in its low
  data bits; ``invalidate`` is low, because it is meant for an idle cache.
  ``m_req_ready``, ``m_hit_ready``, ``m_target_ready``, the error and the
  other data bits are free. To keep the proof small, lines take the 32 values
  of bank 0 below 64, which reach every port and both sets with more tags
  than ways. A direct read counts as answered when it leaves the bank.

Results
~~~~~~~

The figures below come from runs of ``make formal`` targets on this commit,
on a machine shared with other jobs (load average 50 to 80 on 8 cores), so
wall times were 10 to 20 times the CPU time. CPU is the user and system time
of the proof and every step under it, which is close to what the proof takes
on an idle core. Each line's assertions also run in the simulations named
beside it, because the checker is bound to every instance of the module.

================= ======= ===== ======== ======== ======= ==========================================
Proof             Mode    Depth Result   Wall (s) CPU (s) Simulation with the same assertions
================= ======= ===== ======== ======== ======= ==========================================
fifo-flops-3      full          pass     103      6       ``test-lib-fifo`` and every other test
fifo-flops-4      full          pass     91       5       as ``fifo-flops-3``
fifo-ram          full          timeout  903              ``test-lib-fifo``, ``test-lib-fifo-macros``
fifo-ram-head     full          pass     49               as ``fifo-ram``
skid              full          pass     19       1       ``test-lib-skid`` and every other test
rr-arb-3          full          pass     2                ``test-lib-arb`` and every other test
rr-arb-4          full          pass     1        0       as ``rr-arb-3``
mport             bounded 15    timeout  902              ``test-mport-*`` and the top-level tests
mport-cover       cover   15    pass     115      9
ret-order         bounded 16    pass     848      60      ``test-hostret-ret*`` and the top-level tests
ret-order-cover   cover   16    pass     378      34
ret-settled       bounded 20    pass     1995     132     as ``ret-order``
ret-settled-cover cover   20    known    1018     79
occ-lookup        bounded 13    pass     2457     163     ``test-occ-*`` and the top-level tests
occ-lookup-cover  cover   13    pass     280      33
occ-lane          bounded 14    pass     256      18      as ``occ-lookup``
occ-lane-cover    cover   14    pass     217      20
occ-update        full          pass     155      12      as ``occ-lookup``
occ-update-cover  cover   6     pass     23       1
creq-places       bounded 12    pass     266      16      ``test-creq-*`` and the top-level tests
creq-places-cover cover   12    pass     68       6
walk-bank         bounded 13    pass     296      10      ``test-walk-*`` and the top-level tests
walk-bank-cover   cover   13    pass     78       4
ocache-bank       bounded 13    pass     1410     102     ``test-ocache-*`` and the top-level tests
ocache-bank-cover cover   13    pass     224      20
================= ======= ===== ======== ======== ======= ==========================================

The first cycle at which each cover can be reached, with the reset cycle as
cycle 0:

================= ========================================================
Proof             Covers (cycle)
================= ========================================================
mport             read issued (4), beat taken (5), ID reused after its beat
                  (6), both IDs' two places out (8), response (9), the
                  followed request's response (9)
ret-order         epoch settled (8), result write (13), completion record
                  (14), record acknowledged (15)
ret-settled       the same four at the same cycles, an epoch with a read
                  settled (18) and an epoch released (18); the release of an
                  epoch with a read is not reached within 20 (listed as a
                  known failure)
occ-lookup        step lookup, LF lookup and lookups on both banks in one
                  cycle (8), both halves of a two-bucket step (9)
occ-lane          two halves of one step on consecutive cycles (3), LF result
                  (7), partner result (7), one-bucket step result, error
                  result, and a step and an LF result together (10),
                  two-bucket step result (11)
occ-update        result, failed result, results on consecutive cycles (4)
creq-places       pick, three picks on one port, side read (2), pick used by
                  its read, pick given back, last place taken by a side
                  read (3), full port (4), read sent on a port (6), queue
                  full of entries (9)
walk-bank         LF step, sample read, walk record, the followed walk's
                  record and all slots busy (6), a slot reused (7)
ocache-bank       MSHR allocated (4), line read and merge (5), direct read
                  and fill (6), hit and target answer (12)
================= ========================================================

``ret-order`` and ``ret-settled-cover`` ran on the result writer before its
drop wait limit was added. That limit acts only on a dropped position, which
their harness never drives, and they were not run again.

``fifo-ram`` and ``mport`` ran out of their 900 seconds in the first run on
this commit, under the load described above, and were not run again; their
RTL and assertions are unchanged since they last passed, in 126 and 86
seconds on a machine with a load average of about 20.

The proofs were run one target at a time, at most three at once, at a low
priority on the shared machine, which is why wall times were 10 to 20 times
the CPU times. A whole ``make formal`` run was not finished on this commit:
it was started twice and stopped to give the machine to the new and changed
proofs. The CPU times measured add up to 731 seconds over 21
tasks. The CPU times of the other four were not measured on this commit
(``fifo-ram``, ``fifo-ram-head``, ``rr-arb-3`` and ``mport``); their wall
times in the earlier run add up to about 240 seconds. So a whole run takes
about 1,000 CPU seconds, and with one job a core on 8 idle cores about
3 minutes of wall time, bounded below by the longest single task
(``occ-lookup``, 163 CPU seconds). That is an estimate from these figures,
not a timed run.

``fifo-ram-head`` once failed. A FIFO of more than 4,096 bits sent a push to
its RAM while the RAM read of an earlier entry was in flight, even with room
in the head buffer. With one entry in the head and one in the RAM, a pop then
emptied the head while the RAM read was in flight, so ``count`` was 1 and
``m_valid`` 0 for a cycle. Nothing was lost or reordered. Such a push now
goes into the head in the same cycle as the fetched entry, so the library
document's rule holds as written, and ``fifo-ram`` and its bound twin check
it too.

Full proofs are used where they finish: the library proofs and
``occ-update``, whose stages hold nothing beyond the three results in flight,
so k-induction closes at depth 5. The other unit proofs are bounded, because
a full proof did not finish in 15 minutes (``mport``, ``occ-lookup`` and
``walk-bank`` were tried with property-directed reachability first,
``ret-order`` was too large to try, ``ocache-bank`` reached frame 13 without
a result after six minutes). Each bound is at least the cycle of the
proof's last cover, so every key event named above happens within the bound,
and the properties are checked on every trace that leads to it. The one
exception is the release of an epoch with reads in ``ret-settled``, listed in
``dv/formal/known_failures.txt``. What the
bounds do not reach:

- ``mport``: every ID's two places out and an ID reused, but not a long run
  of reuse.
- ``ret-order``: the first completion record and its acknowledgement, of a
  batch without reads, against an older epoch of its ring; not a run of
  completions. A batch with reads settles only at cycle 18, so
  ``ret-settled`` follows it with 2 epochs and one read a batch, at depth 20;
  its completion record and the release of its epoch lie beyond that. Both
  check the settled bits of count jobs only:
  no record slot is reserved and no position dropped, so reserved slots and
  dropped positions, the hazards that the result writer's review works
  through, are checked by the bound checker of ``kn_ret_epoch`` in simulation
  and by no proof.
- ``occ-lookup``: lookups and their ownership. The first LF result of the
  whole unit comes at cycle 15 and the first step result at cycle 18, beyond
  the depth that finishes, so its result assertions hold only because no
  result is reachable, and they do not count. ``occ-lane`` and
  ``occ-update`` prove them on the lane instead, where the first step result
  comes at cycle 10; what they leave out is the path from the lookup queues
  to the lane, which the lookup properties of ``occ-lookup`` and the
  simulations cover.
- ``occ-lane``: the data task, which checks LF rows against a plain count
  at depth 9, was started but not run to the end on this commit, so its cost
  is unknown and it is not part of ``make formal``; it is run by hand with
  ``sby -f kn_occ_lane.sby data`` in ``dv/formal``. Step intervals are left
  to ``occ-update`` and the tests. ``occ-update`` leaves out the opposite
  start of an A or C step, which adds two or three sizes split at bit 20: the
  solvers did not finish that sum against the plain one (bitwuzla ran 10
  minutes at the first result, and yices and ``abc bmc3`` were stopped after
  3 minutes on a loaded machine), so it is checked by the tests, with counts
  that cross 2^32.
- ``creq-places``: a full port, a last place taken by a side read and the
  queue filled by entries, with 4-place queues, not the shipped 8.
- ``walk-bank``: a few walks and slot reuse.
- ``ocache-bank``: a first allocation, merges into it, its line read,
  return and fill, and the first hit and target answer after it. At depth 12,
  the bound before pick-time reservations, the cover task reached neither a
  hit nor a target answer, so the bound is now 13. It does not
  reach a second fill, the reuse of an MSHR or a full fill buffer, which the
  tests and the bank model cover.

The walk bank proof sees events only as the requests they make, not the
bank's internal event pipeline.

Coverage
--------

``make coverage`` runs every unit test and a fixed list of 35 top-level tests
again under Verilator, with line and user coverage (``--coverage-line
--coverage-user``), assertions on and the same bound checkers, and merges the
runs with ``verilator_coverage``. ``make coverage-all`` does the same with
every top-level test, for the full figures before a release. The rules of
``dv/coverage/coverage.mk`` are the test rules themselves: a second make
redefines ``SIM_TEST`` so that each test builds its bench with
``dv/coverage/cov_test.sh`` and runs it in ``build/coverage/test/<name>/``,
judged as ``make test`` judges it. ``cov_report.py`` then writes
``build/coverage/report/summary.txt``, the list of missed lines and branches
(``missed.txt``) and annotated sources (``annotated/``). It fails on a failing
test, a passing test without coverage data, a line of the data file it cannot
parse, an exclusion that matches no line or no coverage point, a line or
branch figure under 90% and a missed cover point.
``dv/coverage/check_tools.sh`` fails first when a program it calls is
missing. ``make coverage-report`` reports again from the runs already in
``build/coverage``, and a list of tests can be run with ``make coverage
COV_TESTS="..."``.

The top-level list (``COV_TOP_TESTS``) holds the directed tests of every
cover point and corner of the test plan, the error, fault, reset and register
tests, and one test of each ring, credit and backpressure path. Three of them
are full-size tests, which run at the coverage size, and the rest use
``TB_SMALL``. Left out are the long runs (the counter, full-batch, random and
performance tests, several CPU-minutes each) and tests whose path another
listed test already takes. As a check, the 33 top-level runs of the figures
below were merged again without eight of them (counters, random-s1,
random-s2, smem-r4, abort, batch-sizes, locate-dram-error and single-full),
and the merge lost two lines and 13 branches (96.4% of lines and 97.4% of
branches, against 96.5% and 98.4%).

The run order keeps the machine busy. One test of each top-level build goes
first, so that both builds start at once, then the unit tests while those
builds compile, and then the other top-level tests, longest first. A test
waiting for the build it shares still holds a make job, which is why the
top-level tests do not all go first.

The figures count the shipped RTL only, which is the files of
``rtl/kn_top.f``, so the checkers in ``rtl/chk`` and the macro models are left
out. A line counts as covered when every Verilator block over it ran at least
once in some run, and a branch is one arm of an ``if``, ``else`` or ``case``
item. Points are merged over parameter sets and instances, so a line of
``kn_fifo`` counts once however many FIFOs there are. Note that a line of a
combinational block counts as soon as the block is evaluated, whatever the
values, so the branch figure says more about what a test reached.

Builds
~~~~~~

One build serves every test with the same file list, top and defines. The
unit tests keep their own sizes. The top-level tests with ``TB_SMALL`` keep
the small sizes, and the full-size tests run at the coverage size of
``dv/coverage/top_size.f``, because a full-size build runs too slowly here.
The full size stays with the simulator in ``make test``. The walk engine
takes at most as many walk slots as there are contexts, so both are 16.

=================  ==========  ==============
Parameter          Coverage    Full size
=================  ==========  ==============
CONTEXTS           16          512
LINES              64          1,024
MSHRS              8           64
PORT_IDS           16          256
WALKS              16          512
CONTIGS            256         16,384
EPOCHS             16          128
=================  ==========  ==============

Verilator inlines every task at each of its calls, so the testbench's initial
block becomes one C++ coroutine that holds the code of every test in the
build. With all top-level tests in one build it came to about 1.6 million
lines (150 MB). ``trim_tb.py`` therefore copies the top-level testbench into
the build folder with the dispatch arms of ``+test=`` cut down. In ``make
coverage`` it keeps the arms of the listed tests whose rules give the same
build words (the defines, without the plusargs), which it reads from the
rules in ``dv/tb/*.mk``, so the list gives exactly two top-level builds. In
``make coverage-all`` it keeps one of four groups of tests (a hash of the
test name) per define set. One group gives a coroutine of about 420,000 lines
in ``Vtb_tb__0.cpp``, and the compiler took most of the build over it. More
measures keep a build short:

- ``dv/coverage/coverage.vlt`` turns coverage off in the testbench's own
  files and in the unit benches, so only the RTL, its checkers and the cover
  points are instrumented. This took 29,116 counters out of one group's
  initial block (40 MB of C++ down to 37 MB). ``tb_cover.svh`` and
  ``rtl/chk`` keep their coverage, because the cover points live there.
- ``cov_test.sh`` verilates and compiles in two steps. Between them it moves
  every file that holds a testbench initial block to the run-once class list,
  which is compiled at -O0, while the model stays at -O1.
- The unit benches are compiled at -O0 throughout. Their runs take seconds,
  while the kn_occ benches alone give about 220 MB of C++ each.
- At most ``COV_BUILD_SLOTS`` builds (2) run at once, each with
  ``COV_COMPILE_JOBS`` compiler jobs (3), whatever the number of make jobs
  (``COV_JOBS``, 6). A top-level build takes over 3 GB.

The build log of each bench (``build/coverage/build/<top>-<key>/build.log``)
ends with the time of both steps, which the test log repeats. Measured on the
group that holds ``test-top-single`` (``TB_SMALL``) and, for the whole
build, on the five top-level builds made since, with the load average of the
shared machine between 15 and 50:

==================================  =========================  ===================
Step                                Before                     After
==================================  =========================  ===================
``Vtb_tb__0.cpp`` alone             over 15 CPU-minutes at     2.0 CPU-minutes at
                                    -O1, stopped unfinished    -O0, 3.2 GB
Verilator                           47 seconds wall            48 to 61
                                                               CPU-seconds
Whole C++ build (``-j2``)           not finished               9.8 to 12.5
                                                               CPU-minutes, 8.5
                                                               to 30 minutes wall
==================================  =========================  ===================

Two other ways were tried and dropped. Verilator 5.052 refuses
``no_inline`` for tasks in a configuration file ("Unsupported"), and
``--output-split-cfuncs 5000`` leaves the coroutine whole, because it splits
only ordinary functions. The number of groups was left at four and was not
measured against other counts.

Each run starts every variable, testbench included, from a random value drawn
from the test's seed (``+verilator+rand+reset+2``), where the simulator
randomizes only the module under test.

Runs
~~~~

Each run is limited to ``COV_RUN_CPU`` CPU seconds (3,600 by default), with
a wall-clock limit of ``COV_RUN_TIMEOUT`` (7,200 s) behind it that only stops
a run which no longer uses the CPU. A test's own limit, ``COV_TIMEOUT``
(10,800 s), includes the wait for the build it shares. A limit in wall time
alone failed tests on the shared machine: after 20 minutes of wall time,
``test-top-full-batch`` had used 6.3 CPU-minutes and was stopped unfinished.

The model runs at about 1,500 cycles per CPU-second at the small top-level
size (``test-top-index-regs``, 453,840 cycles in 305 CPU-seconds, and
``test-top-batch-sizes``, 193,065 cycles in 117), so most small top-level
runs take one to four CPU-minutes. A profile of ``test-top-index-regs`` (perf, 40 s of
the run) put 99% of the time in the model, about 20% of it in the sampling
and enable checks of the assertions, and 0.2% in the testbench's initial
block, so compiling that block at -O0 costs no run time.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` is the only place where a line of the RTL is
taken out of the figures. Each row gives the file, the text of the line (which
must stand exactly once in that file, so the row follows the line when code
above it moves) and the reason no test can reach it, for example the default
arm of a case whose items cover every value, or a branch built only at sizes
that no shipped build uses. Every point on that line leaves both figures, and a
function header takes the whole function. The rows so far are the RAM
wrappers' tiling functions and kn_count_sum's ``counter_width`` and
``counter_first``, all of which run only at elaboration, and the default arm
of kn_host's ring register read, whose case lists every word offset of the
ring block.

Cover points
~~~~~~~~~~~~

The test plan's cover points are written as cover properties and
covergroups. Those on RTL signals sit in ``rtl/chk/<module>_cover.sv``, each
with its bind statement, and ``cover_files.py`` adds the file of every module
that a build compiles, so the unit benches reach them too. The SMEM points are
sampled by the top-level scoreboard (``dv/tb/tb_cover.svh``) from the records
it has accepted. Counts are summed over all runs. A point ending in ``_each``
must be hit in every instance.

================================ ============================ ==========================================
Cover point                      Where                        Hit when
================================ ============================ ==========================================
sentinel_row                     kn_occ_lane                  A search step counts a bucket that holds
                                                              PRIMARY
bucket_offset_0, _127            kn_occ_lane                  A search step counts at bucket offset 0
                                                              or 127
occ_count_carry_32               kn_occ_lane                  A bucket count plus popcount carries
                                                              into bit 32
all_mshrs_taken                  kn_ocache_bank               Every MSHR of a bank is valid
all_ids_taken                    kn_mport                     A request waits with both reads of every
                                                              ID of the port open
fifo_full_each                   kn_fifo                      Each FIFO instance is full once
result_area_overflow             kn_ret_place                 A record does not fit its result area
abort_many_epochs                kn_ret                       A ring is aborted while more than half of
                                                              the epochs are open
dram_error_many_epochs           kn_ret                       A MEM_ERROR summary while more than half
                                                              of the epochs are open
status_cg.code (10 bins)         kn_ret                       Each status code in a summary, an epoch
                                                              setup or an error report
sample_straddles_line            kn_loc_walk_sample           A sample read takes two lines
sample_straddles_page            kn_loc_walk_sample           The same, with the first line ending a
                                                              4 KB page
seed_crosses_contig_start        kn_loc_contig                A located seed crosses a contig start
seed_crosses_strand_end          kn_loc_contig                A located seed crosses the end of the
                                                              forward strand
reset_traffic_then_access        kn_top                       Reset comes with bus traffic in flight and
                                                              a register access is offered in the first
                                                              cycle after it
walk_two_lf_steps                kn_loc_walk                  Both LF lanes hand over a step in one
                                                              cycle
smem_cg.kind.palindrome          scoreboard                   An SMEM equal to its reverse complement
                                                              (k = l)
smem_cg.kind.end_at_n            scoreboard                   An SMEM that ends at an N
smem_cg.kind.end_at_read_end     scoreboard                   An SMEM that ends at the last base
smem_cg.kind.cap_exact           scoreboard                   A located SMEM with s equal to the cap
================================ ============================ ==========================================

Figures
~~~~~~~

``make coverage`` has not yet run to the end on the RTL of this release.
The best whole figures merge 103 runs made under its rules: the 70 unit
tests that passed in one run of the unit benches and the 33 top-level tests
that passed in runs of the inner make (``make KN_COVERAGE=1
BUILD=build/coverage <tests>``). Both sets ran on the RTL before the result
writer's RAM tables and the walk engine's output copy, and
``cov_report.py`` merged them. They are not the figures of the released
RTL, whose result writer files changed since.

=============================== ================ ================
Unit                            Lines            Branches
=============================== ================ ================
kn_cluster                      1/1 (100%)       2/2 (100%)
kn_cluster_fill                 6/6 (100%)       16/16 (100%)
kn_cluster_req                  25/25 (100%)     66/66 (100%)
kn_count_sum                    10/10 (100%)     10/10 (100%)
kn_ctx                          202/205 (98.5%)  160/160 (100%)
kn_dma                          63/63 (100%)     81/82 (98.8%)
kn_err                          22/22 (100%)     16/16 (100%)
kn_host                         181/182 (99.5%)  76/76 (100%)
kn_kmer                         21/21 (100%)     6/6 (100%)
kn_loc_contig                   83/83 (100%)     46/46 (100%)
kn_loc_walk                     145/145 (100%)   106/106 (100%)
kn_mport                        30/30 (100%)     28/28 (100%)
kn_ocache                       86/86 (100%)     86/86 (100%)
kn_occ                          229/229 (100%)   160/160 (100%)
kn_rdec                         105/105 (100%)   142/142 (100%)
kn_ret                          170/170 (100%)   278/280 (99.3%)
kn_top                          2/2 (100%)       4/4 (100%)
Library (rtl/lib)               41/41 (100%)     70/70 (100%)
Total                           1422/1426        1353/1356
                                (99.7%)          (99.8%)
=============================== ================ ================

Verilator counts a line only inside an always or initial block, so
continuous assignments and the arms of conditional operators are not in
these figures, and the high figures of the wiring units (kn_cluster,
kn_top) cover only their few procedural lines. The misses are three lines
of kn_ctx, an ``else`` arm of ``kn_dma.v``, one line of ``kn_host.v`` (a ``default`` arm that cannot be
excluded, because its text stands twice in the file), and two branches of
the result writer (a ring's last open epoch retiring in the same cycle as a
new epoch opens on it, and error reports waiting on two rings at once).

Every cover point is hit except ``fifo_full_each``:

=============================== ============
Cover point                     Hits
=============================== ============
sentinel_row                    12,425
bucket_offset_0, _127           78,057; 54,086
occ_count_carry_32              9,031
all_mshrs_taken                 27,182,242
all_ids_taken                   34,726
seed_crosses_contig_start       23,787
seed_crosses_strand_end         13,082
walk_two_lf_steps               497,790
sample_straddles_line           8,847
sample_straddles_page           156
abort_many_epochs               3
dram_error_many_epochs          202
result_area_overflow            48
reset_traffic_then_access       2
status_cg.code (10 bins)        2 (format_error) to 102,907 (ok)
smem_cg.kind (4 bins)           2 (cap_exact) to 799 (end_at_read_end)
fifo_full_each                  missed
=============================== ============

``fifo_full_each`` asks that every FIFO instance be full once. Verilator
sums the instances of one FIFO shape into one point, so the data cannot show
which instance never filled, and the report fails the point. Counted with
per-instance counters in the simulator instead, 170 of the 228 FIFO
instances of the small top level were never full over 25 top-level runs,
among them the context unit's start, free, step and record queues, the
12-mer queues, the cache banks' request, chain and hit FIFOs and the
occurrence unit's crossing queues. Whether each can fill, or is kept from
filling by its producer's credits, was not worked out.

Verilator-only failures
~~~~~~~~~~~~~~~~~~~~~~~

Eight unit tests once failed under Verilator only, and every cause was in
the testbench: word fills whose part-selects ran past the vector
(``test-lib-ram-macros``, ``-fifo-macros``), a preset task that returned on
a falling edge (``test-hostret-regs``, ``-s2``), nonblocking writes of one
process that Verilator commits in the order written, not the order run
(``test-hostret-ret`` and its variants), a comparison against X that a
two-state run cannot hold, a phase started after ``$finish`` (the walk
tests), and a seed-dependent pairing check (``test-ocache-mid``). All are
fixed without changing what the tests check, and
``dv/coverage/known_failures.txt`` now lists only ``test-occ-same-port``,
which fails in the simulator too. The top-level testbench had the same
write-order trap in its register master, which now clears only what is
still set.

Running time
~~~~~~~~~~~~

``make coverage`` runs 106 tests: the 71 unit tests and the 35 listed
top-level tests. Its first timed run (``COV_JOBS=6``, ``COV_COMPILE_JOBS=3``,
two build slots) started at a load average of 5 on the shared eight-core
machine, which other jobs then raised to between 20 and 47. After 22 minutes
of wall time both top-level builds were done and 21 tests had ended (20
passed, and ``test-occ-same-port`` failed as listed), so that run does not
give the wall time on an idle machine. Its parts cost the following:

==============================  ======  ======================================
Part                            Count   Measured cost
==============================  ======  ======================================
``TB_SMALL`` top-level build    1       Verilator 86 CPU-seconds, compiler
(32 tests, 31 dispatch arms)            943 CPU-seconds (781 s wall at -j3)
Coverage-size build (3 tests)   1       46 and 545 CPU-seconds (332 s wall)
Unit builds, -O0                about   33 to 55 CPU-seconds each, and about
                                40      115 for each of the six kn_occ builds
Top-level runs                  35      about 56 CPU-minutes in all, estimated
                                        from the earlier runs at -O1 and from
                                        the simulator's cycle counts at 1,500
                                        cycles per CPU-second
Unit runs, -O0                  71      0.2 to 68 CPU-seconds so far
==============================  ======  ======================================

This adds up to about 2.4 CPU-hours, or about 25 minutes on eight idle cores
if the compiles and runs overlap well. The longest chain is the ``TB_SMALL``
build followed by its longest run (``test-top-index-regs``, about five
CPU-minutes), which is why that test starts first. The initial-block file
of the ``TB_SMALL`` build is 81 MB, and compiling it alone took about eight
minutes and 5.8 GB at -O0. At -O0 the kn_occ unit runs take about six times as
long as at -O1 (``test-occ-4``, 67 CPU-seconds against 9.6), which is still
small against their builds. Those builds took about 20 minutes of wall time
each at -O1 in earlier runs on the loaded machine and under two minutes here.

``make coverage`` has therefore not yet been timed to its end on a quiet
machine, and it does not run in CI. ``make coverage-all`` keeps the old run
of every test in four hash groups per define set, about six CPU-hours for
the top level alone.

Status
------

Every run below was taken on the RTL of this release:

======================== =============================================== ========
Run                      Measured                                        Target
======================== =============================================== ========
test-top-perf-smem       0.935 to 0.957 bucket reads per cycle per port  0.75
test-top-perf-smem       3.47 extension steps per cycle                  1.5
test-top-perf-count      0.944 to 0.953 bucket reads per cycle per port, (none)
                         3.63 extension steps per cycle
test-top-perf-smem-200k  0.629 to 0.645 bucket reads per cycle per port  0.75
test-top-perf-locate     0.1206 located positions per cycle              0.12
======================== =============================================== ========

The locate run makes 23.9 DRAM reads a position (46.4 lookups, 19.1 direct
reads and 1.06 sample reads), with a hit rate of 0.094. Two earlier builds
gave 0.1189 and 0.1212 positions a cycle, so the figure moves by about 2%
with small changes of the lookup path, and its margin over the target is
thin. The runs with port 0's ARREADY held low on 10% of cycles (design
review T7) were taken on the same RTL. Port 0's ARREADY was low on 10.1% of
the window's cycles in both.

========================== ============================================= ========
Run                        Measured                                      Target
========================== ============================================= ========
test-top-perf-smem-ar10    0.877 to 0.894 bucket reads per cycle per     (none)
                           port (port 0 0.894), 3.25 extension steps
                           per cycle
test-top-perf-locate-ar10  0.1196 located positions per cycle, 0.694 to  (none)
                           0.727 DRAM reads per cycle per port, 23.8
                           DRAM reads a position, hit rate 0.074,
                           0.80 of DRAM reads direct
========================== ============================================= ========

Against the runs without the hold, the SMEM ports lose about 0.06 reads a
cycle, and port 0 is not the slowest, because its backlog issues on the 90%
of cycles that it is ready. The queue model of the review predicted a drop
from 0.749 to 0.681 on every port; here every port stays above 0.87. The
locate run falls from 0.1206 to 0.1196 positions a cycle.

The model counts no steps for a fragment shorter than the minimum length,
which the specification lets the engine search, and none for a read that
fails, while the engine counts the steps it made before the failure. The
counter tests therefore lengthen such reads, and the SMEM and locate runs
check counter 2 as at least the model's count. "Reading LO latches HI" needs
2^32 events to be seen at the top level; it is checked in the register
unit's testbench (``test-hostret-regs``), which presets a counter near a
carry.

The known failures are listed in ``dv/known_failures.txt``, and each design
failure is written up with its stimulus in ``dv/tb/FAILURES.md``. The
coverage figures are in the section above.
