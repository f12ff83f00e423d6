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
                    writes. A test can also hold the read data of chosen byte
                    ranges until it releases them. It refuses a write outside
                    every live result area and completion ring, and a byte
                    written twice
``tb_dram``         One per DRAM port. Serves the model's index image a 64-byte
                    line per read, with 200 to 400 cycles of random latency, returns
                    reordered across IDs and in order within an ID, and SLVERR on
                    chosen lines (DECERR when a test asks for it). A test can
                    also set bits in a chosen line, such as a reserved byte.
                    ``dram_fixed_latency`` gives exactly 300 cycles for the
                    performance runs. Two options shape the traffic: one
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
the model's extension arithmetic. With re-seeding on, the same search runs the
re-seed searches of each first-round anchor right after its backward pass:
every qualifying output gets one search from ``floor((b + e) / 2)`` with
m = s + 1, at most four of them per anchor, in the order the backward pass
found them. A read whose search reads a failing bucket or 12-mer line in
either round must end with MEM_ERROR, with its records a prefix of the
model's and its summary counting them. The engine ends the read at its first
failing read, so the search stops there too, and the read must have written
exactly the SMEM records that the search found before that read (at most
that many when its result area overflowed or a result write failed). The
other reads must match the model, and for those the testbench also checks
that its own search finds the model's SMEM records in order and its step
count, so that the search copy cannot drift. Only a fragment shorter than the
minimum length may end either way, because the model does not search it and
the specification does not say whether the engine does. A read whose short
fragment reads a failing line may then end OK with the model's records, or
with MEM_ERROR after the records found before that fragment or before a later
failing read. A read that overflows its list is judged like any other, since
the specification fixes where its forward pass stops and which anchor comes
next. Every read with status OK must have exactly the model's records. A
test with DRAM errors ends with a ``dram:`` line that gives the SMEM and
locate reads traced, those that read no failing line, those that failed only
in a short fragment and the MEM_ERROR reads whose records were counted.

A read whose length or bases came in a failed host burst must end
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

Checker cost
~~~~~~~~~~~~

The bound checkers in ``rtl/chk/`` take most of the simulation time of the
top-level tests, so their models are kept incremental. In the memory port,
cache bank, walk and top-level checkers, a count kept per ID, walk or slot
is updated only for the entries that the cycle's handshakes name, and a
search over every entry runs only when a running count says it can fail or
when a handshake or index is unknown. When a checker was recoded this way, a
fault was planted in a copy of the RTL, or forced in a copy of a unit bench,
and run against the old and the new checker. Both gave the same errors at
the same times. With bit 0 of the memory port's ARID tied low,
``test-mport-random`` reports "third read issued on ID 0" (``kn_mport_chk``)
and "ARID 0 issued with two reads open" (``kn_mport_props``) at time 41, and
without the port's outstanding count in ``busy`` it reports "idle with ID 0
outstanding" at time 21. With bit 3 of cache bank 0's hit slot forced high,
``test-ocache-small`` reports a hit for a slot not waiting
(``kn_ocache_bank_props``) at time 1135, and without the hit queues in the
bank's ``busy`` it reports the bank idle with an answer owed at time 215.
With the k-mer unit's port fold inverted in bit 0, ``test-top-single``
reports a line read offered to the wrong port (``kn_top_chk``) at time 3311.
With bit 1 of the walk unit's line return tag forced high,
``test-walk-basic`` reports sample lines for walks with no read
(``kn_loc_walk_chk``) from time 5005.

The ready store's checker (``kn_ready_lists_chk``, bound to every ready
store) uses clocked immediate checks and skips an edge only where the store
is empty and every port is quiet, compared with ``!==`` so that an unknown is
never quiet. On the top-level tests it works on fewer than 0.3% of its
edges. Its faults were forced on the ports in a copy of the lists bench (8
entries, 4 lists, seed 92), among them a busy flag or a count on an empty
store, a head shown for a free entry, unknown takes and moves in a
four-state run, a take and a move of one head, a head held low for three
cycles, head data changed and a push of a held entry. Every plant gave the
same messages at the same edges with the old and the new checker. Note that
the checker reads the ports at the edge itself, so a port driven by a
blocking assignment on the rising edge would be seen one edge early. Every
driver of the product and the benches changes on another edge or by a
nonblocking assignment.

Tests
-----

The CI tests use a 20 to 50 kb genome. Most run at small sizes (4 contexts,
8 IDs per port, 2 MSHRs, 8 epochs, 4 walk slots) to reach full queues and ID
and MSHR exhaustion. The ``-full`` tests use the default sizes. Each takes a few
CPU-seconds to about 4.5 CPU-minutes in the simulator, and the build
document, "Run time", gives the time of the whole step.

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
test-top-random-s1/-s2          Random count batches on four rings, two rounds of six
                                batches of 1 to 40 reads
test-top-random-full            One round of the same at full size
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
test-top-desc-fault-job         SMEM descriptors with job bytes 0x8C, 0xFF, 0x9F,
                                0xB9 and 0x8E and valid fields otherwise (minimum
                                length 19, one read of 20 to 40 bases), posted one
                                at a time to a ring of four descriptor and four
                                completion slots. Each completes DESC_FAULT with its
                                tag, sequence number and whole job byte, zero counts
                                and reserved bytes, and nothing fetched or written.
                                The first sets the error code, each raises the error
                                interrupt again after the host has cleared it, and a
                                good SMEM batch runs after the last. The
                                scoreboard expects the descriptor's job byte in every
                                DESC_FAULT record, so the other descriptor-fault
                                tests check it too
test-top-desc-fault-job-full    The same at full size
test-top-desc-fault-irq         The ring's error interrupt at every error status.
                                Ring 0 gets a descriptor with a nonzero reserved byte,
                                one with a read count of 0 and a count batch with one
                                read of 321 bases. A ring picked from the seed
                                (1 to 15) then gets a read of 65,535 bases as its first
                                error and, one small batch each, a read of 0 and one of
                                400 bases, SLVERR and DECERR on a bucket line and on a
                                12-mer line, SLVERR on a sample line of a locate walk,
                                a reserved bit in a bucket line and in one 12-mer
                                entry, SLVERR on the length table and on read data, a
                                job byte above 2, a reserved bit in bytes 0x30 to 0x3F,
                                a failed summary write and a failed descriptor fetch.
                                After each completion the ring must keep its first
                                error code, its bit (16 + q) must be the only error bit
                                of IRQ_STATUS set, with irq high, and the host clears
                                it and reads 0 with irq low. A read with an N, between
                                the first error and the later ones, must leave the bit
                                clear and irq low. The failed fetch must also set
                                FAULT, and the ring is then cleared and runs a good
                                batch. ABORTED is not tried, because an abort sets the
                                same bit when it is done
test-top-desc-fault-irq-full    The same at full size
test-top-reset                  Reset in mid-traffic with the bus models reset too
                                (design review R9), a register read and write in the
                                first cycle after reset, reset values, a 256-read batch
                                after it, and a reset while idle
test-top-reset-strict           The same with the first cycle of reset checked
test-top-index-regs             Index, contig and ring registers refused with SLVERR
                                while busy; index rewritten while idle; a second index,
                                then the first again (design review R8). Count
                                batches of 32 reads, 16 after the rewrite
test-top-cpl-credit             Ring 0 with two completion slots whose host reads no
                                completions, while ring 1 completes ten batches; then
                                ring 0's host catches up
test-top-cpl-write-error        SLVERR on a completion write: CPL_PROD holds, FAULT,
                                RING_FAULT, error interrupt, no later record
test-top-ring-fault-irq         RING_FAULT as a later error of a ring, with only the
                                error interrupts enabled. Ring 9 completes DESC_FAULT
                                and then a descriptor fetch error. Ring 3 gets three
                                descriptors with one doorbell and SLVERR on the first
                                one's fetch. Ring 9, already faulted, gets a doorbell
                                past its ring size, then a second one with another
                                PROD still past it and a write of the same PROD
                                again, and ring 12 a completion write error after a
                                LENGTH_ERROR read. After each error the
                                ring's error interrupt must be set with irq high, and
                                the host then clears it. FAULT and the first error
                                code are checked after each error, and the code must
                                stay DESC_FAULT on ring 9 and LENGTH_ERROR on ring 12.
                                On ring 3 the host memory holds the read data of all
                                three descriptors until all three fetches have been
                                issued. It then lets them go one at a time, each
                                later one after the host has cleared the interrupt
                                raised by the one before. The first is answered
                                SLVERR, the second SLVERR on the faulted ring and
                                the third with good data, and each batch must
                                complete RING_FAULT with the interrupt raised again.
                                The test fails when a later fetch is not issued
                                within 20,000 cycles, because its check then cannot
                                run. On ring 9 a PROD write that enables only bytes
                                2 and 3 is no doorbell, so nothing may rise for 256
                                cycles and PROD must read back unchanged, and after
                                every doorbell of ring 9 CONS and CPL_PROD must not
                                move. Ring 5 (four entries) gets doorbells of PROD 5
                                and 9 while disabled, which must raise nothing.
                                Enabling it must fault it once, with RING_FAULT as
                                its first code, the interrupt raised, nothing more
                                for 256 cycles after the host's clear, no
                                descriptor fetched and no completion written. After
                                disable and CLEAR a doorbell of 9 is undone by a
                                second CLEAR, and the ring then enables with nothing
                                raised. Ring 9 then runs a good batch after disable,
                                CLEAR and enable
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
                                line and a 12-mer line while four rings run six
                                batches each; ``-full`` at full size with four
                                batches a ring
test-top-locate-reset           Reset after 40 sample reads, a register access in
                                the first cycle after it, then locate again
test-top-locate-random-s1/s2    Random locate batches with host backpressure, DRAM
                                reordering and SLVERR (s1), two rounds of six
                                batches; ``-full`` one round at full size, with
                                SLVERR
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
test-top-dram-error-load-full   The same at full size with four batches a ring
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
test-top-port-hold-locate       One DRAM port's ARREADY held low for 5,000 cycles in the
                                middle of a locate-heavy mix (64 contexts and walk
                                slots a cluster, 8 IDs a port, 400 kb genome). AR
                                handshakes are counted per port in windows of 500
                                cycles. Described below
test-top-port-hold-smem         The same with an SMEM mix
test-top-port-hold-locate-full  The locate-heavy hold at full size, 16 rings
test-top-port-hold-smem-full    The SMEM hold at full size, 16 rings
test-top-port-hold-release      Two holds in turn on an SMEM and locate mix at the
                                sizes of test-top-port-hold-smem: port 2 for 5,000
                                cycles, then port 0 for 3,000 from 1,000 cycles after
                                port 2's release. Described below
test-top-port-hold-release-     The same at full size, 16 rings, ports 0 and 3
full
test-top-slow-port-locate       Port 1's ARREADY low on 83% of cycles (ready on about
                                15%) under a locate-heavy mix and 12-mer reads of that
                                port: bucket reads keep a quarter of its reads.
                                Described below
test-top-slow-port-ready        Port 1 ready on about 2.7% of cycles, so that ARREADY
                                and not its IDs limits it, under a locate mix whose
                                walks are sample reads and 12-mer reads of that port.
                                Described below
test-top-slow-port-old-share    test-top-slow-port-ready on a copy with the request
                                path from before the port was shared, a deliberate
                                test bug: it must fail by the pick wait bound.
                                Described below
test-top-locate-abort-          Rings 1 and 2 aborted in consecutive writes while
inflight                        every port has at least three quarters of its reads
                                in flight (64 contexts and walk slots a cluster, 8
                                IDs a port), with locate and count batches on four
                                rings. The abort checks below for both rings, the
                                other rings exact, then both rings recover
test-top-locate-slverr-ports    SLVERR on a search line and a walk line of every
                                port while four rings run locate batches, with DRAM
                                returns gated to 60 cycles in 600 so that error
                                responses meet. Fails unless every port gave SLVERR
                                and two ports did so in one cycle. Then the large
                                batches again without errors
test-top-locate-reset-hold      Reset in mid-traffic of a locate mix while port 2's
                                ARREADY is held low and a read waits on it, a
                                register read and write in the first cycle after
                                reset, then a clean locate, count and SMEM batch
test-top-reset-fast-b           Reset in the cycle after a result write's W handshake,
                                with every write answered in the next cycle, then
                                the access and clean run as above
test-top-ret-fast-b             Batches of one to three reads, count, SMEM and locate,
                                four on each of the 16 rings, so that the 8 epochs
                                are freed and taken again back to back. The host is
                                always ready and answers every write in the next
                                cycle. Counters 0, 1, 5 and 7 against the batches
test-top-ret-race               Twenty-four one-read batches (genome reads of 24 to 48
                                bases) on each of four rings, posted with one doorbell
                                a ring and answered as above.
                                Fails unless some batch's first result write comes
                                before, or within 16 cycles of, the completion write
                                of the batch ahead of it
test-top-ret-drop               Every write into the first 128 position slots of a
                                locate batch of eight repeat seeds at cap 1,023 fails.
                                The batch must complete WRITE_ERROR with every read
                                counted, at least 256 of the model's positions must
                                be missing, and no record of it may be written more
                                than 1,000 cycles after its first failed write. A
                                batch behind it on its ring and one on another ring
                                are exact
test-top-cover-epochs-fast-b    test-top-cover-epochs with every host write answered
                                in the next cycle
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

Held DRAM port
~~~~~~~~~~~~~~

The ``test-top-port-hold-*`` tests measure the claim that a DRAM port whose
ARREADY stays low stops only the work that needs it (the interface
specification, "Held DRAM port"). Each test posts its batches, waits for 1,500 DRAM
reads (20,000 at full size), counts four windows of 500 cycles for
reference, holds one port's ARREADY low for 5,000 cycles and counts four
windows after the hold. The locate-heavy mix posts locate batches of the
model's repeat reads at cap 16 and minimum length 19, and the SMEM mix SMEM
batches at minimum length 19. At the small sizes each of four rings gets two
batches of 24 reads, and at full size each of 16 rings gets one batch of 8
(locate) or 16 (SMEM) reads.

A monitor keeps for every port the AR handshakes of each window, the cycles
with ARVALID high, and the reads in flight (accepted and not yet returned) at
the window's start. Inside the hold these must hold:

- the held port takes no read, and a read waits on it (ARVALID high) in some
  window, or the hold tested nothing,
- every other port takes a read in each window in which its ARVALID was high,
  or at whose start the other ports together had 24 or more reads in flight,
- the other ports together take a read in each window that starts with 8 or
  more reads in flight on them.

The numbers come from the returns. A read in flight comes back within 400
cycles, inside the window, and frees the context or walk that waited on it.
Its next miss lands on a given port with a chance of about one in four,
because the port of a line is a fold of its address. With 24 such returns the
chance that none of them leads to a read on one port is below one in a
thousand, so a silent port then means that its lookups were held up. A
context or walk whose next line sits on the held port may wait for the whole
hold, so the reads in flight fall as the hold goes on and the late windows
are not judged. Work must remain when the hold ends. Every record is then
checked as usual, and at the end counters 0, 1, 5 and 7 must equal the
descriptors, reads, AR handshakes and OK positions that the testbench saw.

``test-top-port-hold-release`` holds two ports in turn. Its batches alternate
between SMEM and locate over the rings, and the second port is held 1,000
cycles after the first one's release, while the first port still has reads
waiting or in flight. Each hold is judged by the rules above and by one more.
In a window that starts with 24 or more reads in flight on the free ports,
those ports must take at least half as many reads. Each of those reads
returns inside the window and frees a context or walk whose next miss lands
on a free port three times in four, so a cluster that goes on with its other
work takes about three quarters of that number. The rules of one read a
window cannot see a cluster whose free ports stop within one window, because
the next window starts with nothing in flight. A read must wait on each held
port at its release, and the port must take a read within 1,000 cycles of
it. Every record and counters 0, 1, 5 and 7 are then checked as above. The
full-size test holds port 0 and then port 3, with 16 SMEM or 8 locate reads
a batch on 16 rings.

Before the port-independence change every lookup of a cluster stopped
within a few hundred cycles of the hold. In ``make
test-top-port-hold-smem`` (seed 112) no port took a read from about 1,000
cycles into port 2's hold, ``-smem-full`` took no read in a window that
started with 62 in flight, and both release tests failed the rule above (in
``make test-top-port-hold-release``, seed 123, the window from cycle 15,136
started with 35 reads in flight on ports 0, 1 and 3, which took 12, and none
from 15,636 to the release). The two small and two full-size tests of one
hold then passed the window rules only where the collapse fitted in one
window. With the change all six tests pass. In ``-release`` the free ports
took 148, 154 and 83 reads in port 2's hold and 70, 148 and 74 in port 0's,
every judged window took at least 0.89 times the reads in flight at its
start, and each released port took a read in the next cycle. In
``-smem-full`` ports 0, 1 and 2 took 153, 141 and 148 reads during port 3's
hold, against 41, 52 and 50 before. The free ports still go quiet 2,000 to
3,000 cycles into a hold, as contexts and walks come to wait on the held
port, and those late windows are not judged.

The load tests take the following, measured on the shared machine at a load
average of 40 to 60 on eight cores, so an idle machine runs them several
times faster:

=============================== ========== ===============
Test                            Cycles     Wall time (s)
=============================== ========== ===============
test-top-port-hold-locate       505,037    820
test-top-port-hold-smem         529,740    594
test-top-port-hold-locate-full  335,766    824
test-top-port-hold-smem-full    368,293    648
test-top-port-hold-release      592,709    280
test-top-port-hold-release-full 344,321    300
test-top-locate-abort-inflight  172,087    237
test-top-locate-slverr-ports    270,799    480
test-top-locate-reset-hold      110,098    267
test-top-reset-fast-b           119,504    202
test-top-ret-fast-b             103,169    293
test-top-ret-race               126,358    153
test-top-ret-drop               179,558    351
test-top-cover-epochs-fast-b    86,870     221
=============================== ========== ===============

Most of the cycles of the hold tests are the work left after the hold, which
is posted so that the ports are busy until it ends.

Slow DRAM port
~~~~~~~~~~~~~~

A slow port must be shared between lookups and 12-mer or sample reads
(the interface specification, "Held DRAM port"). The request path's bench
and two top-level runs measure it.

``test-creq-full`` runs the request path alone for 20,000 cycles with every
port ready on 15% of cycles, both banks and the aged slot picking on every
port, and both side sources offering on every port 60% of the time. For
each port it counts the places that picks took while a side read was held
for the port, and the side reads that entered while a lookup waited for it.
Each kind must take at least a third of those places, over at least 500 of
them. Before the side reads yielded to waiting picks, the picks took 6 to
10 places of a port against 1,639 to 1,686 side reads, and the banks made
26 cache reads in the run against 12,109 side reads. Now the picks take 519
to 588 places and the side reads 627 to 684.

The request path's checker counts each wait in the reads that the DRAM port
takes from the cluster's queue, at the handshake of the request path's
output, as the specification counts them. Pops of the queue would come out
up to two fewer, because the output's skid buffer can hold two reads when a
wait starts. Every ``test-creq-*`` test prints the longest waits in that
count (at most 25 for picks and 16 for a side read, in
``test-creq-headroom``, against 24 and 15 in pops), against bounds of 27 and
30, and the checker prints every port's at the end of any simulation.
``test-creq-headroom`` judges a side read's wait by the same bound in reads.
Its port is ready on 30% of cycles and picks always wait for it, so a side
read there waits up to 80 cycles, over the 64 cycles that the test allowed
before the change. With the request path from before the change (the copy
below), ``test-creq-full`` and ``test-creq-headroom`` fail the pick bound,
with picks waiting up to 3,095 and 2,994 reads of the port.

Two more unit tests check the rule itself. In every ``test-creq-*`` test a
small reference of the credit rule runs beside the request path and compares
its credit and gate every cycle: credit is earned only while a side read
waits or is offered, a side read spends one, and the gate closes in the
cycle that the last credit is spent while picks wait. ``test-creq-credit``
takes one slow port through picks alone, both kinds, side reads alone and
side reads offered only while the port is open, so that every case of the
rule, the credit's cap among them, is reached. ``test-occ-steps-slow`` runs
the occurrence unit with search steps only on a port that takes a read
every 2 to 4 cycles while side reads always wait. Its bench shares the port
by a model of the request path's rule, driven by the unit's
``picks_waiting``, and the test fails if the port stays closed for more than
27 of its reads while a lookup waits. The occurrence unit's checker asserts
that ``picks_waiting`` is set exactly when a step head, an LF head or the
aged slot waited for the closed port in the cycle before. The mutant
document ("Probes of the slow-port sharing") gives the faults these catch.

Two top-level runs load one slow port. In both, three rings take the
locate-heavy mix of the hold tests (one batch of 16 reads a ring in
``-locate``, 48 in ``-ready``) and a fourth ring takes four count batches of
256 reads of exactly twelve bases whose 12-mer lines lie on port 1, so that
12-mer reads compete with the search and LF steps for that port. A locate
mix alone gives the port about five side reads in 20,000 cycles, too few to
compete. The engine runs at the small sizes with 64 contexts and walk slots
a cluster, so each port has 8 IDs and 16 reads in flight. After 1,000 DRAM
reads the test counts, over 20,000 cycles, port 1's bucket reads (addresses
in the bucket area) and its 12-mer and sample reads, the cycles in which a
read waits at the port with ARREADY low (and of them those in which the
port has a token free), and in each cluster the places taken for port 1
while picks and a side read both waited for it. Bucket reads must be at
least a quarter of port 1's reads, the picks must take at least a quarter
of those places, and both kinds must wait together in at least 200 cluster
cycles. Every record and counters 0, 1, 5 and 7 are then checked as in the
hold tests. At the end the test prints, for each cluster, the longest waits
for port 1 that the request path's checker counted, against the bounds of
27 reads for picks and 30 for a side read.

==================================== ========================================
Run                                  Port 1 and the work
==================================== ========================================
``test-top-slow-port-locate``        ARREADY low on 83% of the cycles in which
                                     the DRAM model would raise it (ready on
                                     about 15%), 400 kb genome, every 32nd row
                                     sampled, cap 16
``test-top-slow-port-ready``         ARREADY low on 97% of those cycles (ready
                                     on about 2.7%), 40 kb genome whose
                                     buckets mostly sit in the caches, every
                                     row sampled, cap 160
==================================== ========================================

At 2.7% the port takes about 0.027 reads a cycle, which at 200 to 400
cycles a read keeps about 8 of its 16 reads in flight, so ARREADY and not
the IDs sets its rate. ``test-top-slow-port-ready`` checks that this holds in
its window: the port must offer a read on all but 5% of its ready cycles,
and a token must be free on at least half of the cycles in which a read
waits for ARREADY. With every row sampled each position is one sample read,
so the walks keep sample reads waiting for the port beside the 12-mer
reads.

The runs gave these figures in the window, and over the whole run from the
window's start to the last batch where the row says so (``make
test-top-slow-port-locate`` and ``make test-top-slow-port-ready``, CPU times
at a load average of about 23 on eight cores):

=============================================== ============= =============
Figure                                          ``-locate``   ``-ready``
=============================================== ============= =============
Port 1 ready cycles                             3,127         530
Ready cycles with no read offered               2,129         0
Cycles a read waited with ARREADY low           5,189         19,470
Of them with a token free                       414           18,758
Reads in flight on average                      15.4          8.0
Bucket reads, 12-mer and sample reads           457, 541      261, 269
Of the 12-mer and sample reads, 12-mer reads    539           266
Cluster cycles with both kinds waiting          11,760        51,123
Places picked, side reads, in those cycles      211, 106      225, 156
Longest pick wait, reads of a cluster's queue   6 to 8        8 to 10
Longest side-read wait, same count              4 to 6        6 to 7
Whole run from the window's start: cycles       286,548       341,088
Whole run: ready cycles                         43,714        9,131
Whole run: ready cycles with no read offered    38,250        3,734
Whole run: a read waited with ARREADY low       29,047        198,278
Whole run: of them with a token free            17,516        187,918
CPU time                                        64 to 96 s    83 to 106 s
=============================================== ============= =============

So ``-locate`` is limited by its IDs (15.4 of 16 reads in flight, and the
port idle on two thirds of its ready cycles), and ``-ready`` by ARREADY. In
``-ready`` the port has nothing to offer on about two fifths of its ready
cycles over the whole run, in stretches with no read queued for it, but
while a read waits at the port a token is free on 95% of those cycles.

``test-top-slow-port-old-share`` shows that the ARREADY-limited run tells
the shared port from the request path before the change by an outcome, the
pick wait bound. It applies ``dv/tests/cases/slowport_old_share.patch`` to a
copy through ``dv/tb/test_bug.sh`` and runs ``test-top-slow-port-ready``
there. The patch is a deliberate test bug. It drops the gate from the side
room, which gives the side room of the request path before the change, so a
side read takes any place with room while picks wait. The credit, gate and
keep-open registers stay, unused by the path, because the checkers bind to
them. The test passes only if the copy fails by the checker's pick wait
bound, and by no watchdog, scoreboard, counter, stimulus or other checker
failure, except the property file's form of the same bound ("picks waited N
reads at M places"). The share criteria may fail beside it, since on the old
path side reads never wait and the places go to them. On this RTL (112 to
131 s of CPU time with the copy's build) the picks of the copy waited up to
50, 44, 21 and 15 reads of the four clusters' queues, against the bound of
27, while side reads waited at most one. In its window the copy gave the
picks 0 of 301 places in 301 cluster cycles with both kinds waiting, and the
same port figures as the shared path (525 ready cycles, none idle, 18,763 of
19,475 waiting cycles with a token free). Its bucket reads were 229 of port
1's 525 reads (44%, against 49% on the shared path), so the bucket share
does not tell the two paths apart. A cluster's 12-mer reads fill at most
eight places of its queue (the 12-mer unit's credits for the port), and the
port opens to picks at seven places or fewer, so 12-mer reads alone keep the
picks out only until one of them leaves. The pick bound broke only after the
window, with the port still at 2.7%, most likely once the walks' sample
reads joined the 12-mer reads (the copy's window holds 7 sample reads among
its 296 side reads).

One run with the simulator's seed 127 in place of 126, made once by hand
and not part of any target, gave the same picture: on the shared path picks
waited at most 13 reads and side reads 13, and on the copy picks waited up
to 72, 46, 28 and 10 reads of the four clusters' queues.

The same copy on ``test-top-slow-port-locate``, where the port is limited
by its IDs, fails by the places alone: the picks took 1 of 254 places,
picks waited 8 to 11 reads of a cluster's queue, side reads none, and 453
of port 1's 995 reads were bucket reads. That run keeps the
specification's bounds and the port's bucket share on the old path.

Re-seeding tests
~~~~~~~~~~~~~~~~

The directed re-seed tests (``tb_tests_reseed.svh``, rules in
``dv/tb/top_reseed.mk``) plant the structures that their cases need into the
genome before any batch is posted. Each planted stretch is new random bases
from the test's seed, written at a free place of the forward reference, away
from the other stretches and from every contig start, and read on the forward
or the reverse strand at random. The model then rebuilds its index, the
engine is programmed with it, and the test checks that the text holds every
stretch at its place. The structures are:

- the specification's S1 read: a 150-base window and two more copies of its
  bases 60 to 89, whose bases on either side differ from the window's and
  from each other's, each followed by the 40 bases that a reverse-case read
  takes after it. The test then checks in the index that the 30 bases occur
  exactly three times and that neither 31-base extension of the window's
  copy occurs elsewhere,
- four copies of 30 new bases for each read of the other order of S1
  (below),
- a staircase for each read of ``test-top-reseed-overflow``: 30 new bases F
  after the read's first bases X, a decoy copy of X and the first 2 to 5
  bases of F, and five copies of F that agree with the read for u bases on
  the left and v on the right, with u rising and v falling between 1 and 9.
  Anchor 0 follows the decoy and reports nothing, so the next anchor lies in
  F, and its backward pass reports one SMEM of size 1 for each copy, each
  of 36 bases or more,
- 40 new bases followed by 300 A for ``test-top-reseed-list``.

The other tests need no structure of their own: their reads are drawn from
the genome or are random bases, and ``test-top-reseed-s2`` keeps the drawn
reads in which the model reports the 15-base SMEM. Because every directed
case is built rather than found, the tests run at any genome seed. The rules
use model seed 15 at the default 40 kb genome, and ``RESEED_GENOME_SEED``
sets another one, as in ``make test-top-reseed-s1 RESEED_GENOME_SEED=3``.

Before posting, each test checks that the model gives its case, for example
[0,150) and then [60,90) with size 3 and RESEED for the S1 read, and fails
when it does not, as it does when a stretch is not at its place or the S1
structure is missing from the index. After completion it looks for the case
in the engine's records, beside the scoreboard's own comparison. The tests whose reads have no fragment shorter
than the minimum length also clear the counters before the batch and require
counter 2 to equal the model's extension steps. A re-seed search too many or
too few then fails the test even when it writes no record, which is how the
S2 case shows.

=============================== =======================================================
Test                            What it covers
=============================== =======================================================
test-top-reseed-s1              The S1 read at minimum length 19, re-seed length 28
                                and width 10: [60,90) with size 3 and RESEED right
                                after [0,150). Two reads built from 20 bases before
                                one copy of the 30 bases and 40 bases after another,
                                where the next anchor's first-round SMEM is written
                                after a re-seed output and starts at or right of it,
                                which a containment test over the whole read would
                                drop. Two reads on four planted copies where a
                                first-round SMEM is written after a re-seed output and
                                starts left of it. The reads again with re-seeding off,
                                where counter 2 must equal the first round's steps
test-top-reseed-s2              Reads with a 15-base SMEM of size 1 between junk, at
                                minimum length 19 and re-seed length 10: it is not
                                reported and must not be re-seeded (design review
                                RS2)
test-top-reseed-overflow        Three reads, each on its staircase, where one anchor
                                has five qualifying SMEMs: RESEED_OVERFLOW, four
                                re-seeds in the model, five qualifying records written
test-top-reseed-list            The 40 planted bases and 200 A: the first round fits
                                its list, the re-seed from the middle overflows it, so
                                LIST_OVERFLOW comes from the re-seed
test-top-reseed-result-overflow A locate job whose result area ends at the S1 read's
                                RESEED record (room for [0,150) and its position,
                                not for [60,90) and its three), then the same batch
                                with room
test-top-reseed-slverr          SLVERR on a bucket line of the S1 read's re-seed
                                forward pass that its first round does not read: the
                                read ends MEM_ERROR with [0,150) alone
test-top-reseed-abort           12 batches with re-seeding at the defaults on three
                                rings, ring 1 aborted in its 64-read batch; at least
                                one read must end ABORTED after writing a qualifying
                                record, then ring 1 runs again after CLEAR
test-top-reseed-reset           Four rings of re-seeding batches, reset in mid-traffic
                                with a register access in the first cycle after it,
                                then two clean re-seeding batches
test-top-reseed-desc            Re-seed fields 321/10, 0xFFFF/10, 28/0 and 0/10 on SMEM
                                jobs, 0xFFFF/0 on a locate job, and 28/10, 28/0 and 0/10
                                on count jobs, each DESC_FAULT with no read fetched;
                                1/65,535 and 320/1 on SMEM and locate jobs run
test-top-reseed-n               Fragments of two bases between Ns at minimum and
                                re-seed length 2 and width 65,535, whose re-seed
                                anchor is the base next to the N; then single bases
                                between Ns at length 1, whose re-seed starts from an
                                interval with size below m
=============================== =======================================================

The reverse case of S1 is built this way because of the order rule. The
first round writes [0,50) from anchor 0, where only the first copy matches,
and its re-seed from 25 with m = 2 finds the 30 bases from 20. The next
anchor is 50, and its backward pass follows the second copy back to 20, where
that copy's base differs from the read's. The two searches stop at the same
base or the re-seed goes further left, so the first-round SMEM never starts
left of the re-seed output written before it. The other order needs a
re-seed output that ends right of its source, which takes four copies of 30
new bases F. The read is X (20 to 26 bases), F and Y (40 bases), and the
copies are planted as follows:

====== ==============================================================
Copy   Bases
====== ==============================================================
A      X and F, then a base other than the first of Y
B      The last u bases of X, F and the first v bases of Y, with other
       bases on both sides
C      F and Y, after a base other than the last of X
D      F and the first t bases of Y (t above v), after a base other
       than the last of X
====== ==============================================================

Anchor 0 follows A to the end of F, and that SMEM's re-seed from inside F
with m = 2 reports F and t bases of Y (C and D) from the start of F. The
next anchor is the end of F. Its backward pass reports C's match from the
start of F and then follows B u bases further left, so that first-round
SMEM starts left of the re-seed output written before it. The test requires
the model to give this order on every such read.

The last case of ``test-top-reseed-n`` is one the specification does not
single out: the re-seed search of a single base starts from an interval
whose size is already below m, and its fragment ends at once. The model and
the plain implementation both report the base again, flagged RESEED, with
that size, so the engine must too.

In ``make test-top-reseed-s1`` (seed 131, genome seed 15) the planted S1
window lies at text position 62,758, with the other copies of its bases 60 to
89 at 41,715 and 13,646. The engine wrote [60,90) with size 3 and RESEED
right after [0,150), both reverse cases and both reads of the other order
showed in the engine's records, and counter 2 read 1,610 steps with
re-seeding and 836 without, as the model has. In ``make
test-top-reseed-s2`` (seed 132) 16 of 48 drawn reads held the 15-base SMEM,
and the engine took the model's 8,498 steps. In ``make
test-top-reseed-overflow`` (seed 133) each of the three staircase reads had
five qualifying SMEMs on one anchor, four re-seeds and RESEED_OVERFLOW. In
``make test-top-reseed-list`` (seed 134) the read takes 5,479 steps with
re-seeding against 228 without. In ``make test-top-reseed-abort`` (seed 137)
57 reads ended ABORTED, 7 of them after a qualifying record. In ``make
test-top-reseed-n`` (seed 140) every one of the 12 reads of each part
re-seeded from a base next to an N.

Every directed re-seed test was also run at genome seeds 1, 2, 3 and 977,
and each passed with its case in the log:

=========== ============ ================ ============== ===================
Genome seed Tests passed S1 batch steps,  Overflow batch Reads ABORTED after
                         re-seeding on    steps          a qualifying record
=========== ============ ================ ============== ===================
15          10 of 10     1,610            2,192          7 of 57
1           10 of 10     1,668            2,194          4 of 52
2           10 of 10     1,627            2,212          6 of 61
3           10 of 10     1,593            2,198          6 of 57
977         10 of 10     1,611            2,203          7 of 57
=========== ============ ================ ============== ===================

Before the structures were planted, ``test-top-reseed-s1`` failed at genome
seed 1, whose genome holds no S1 window.

Faults and the result writer under load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test-top-locate-abort-inflight`` and ``test-top-locate-slverr-ports`` run
at 8 IDs a port so that the IDs run out. The abort test waits until every
port has 12 or more of its 16 reads in flight and writes ABORT to two rings
in consecutive register writes. ``test-top-locate-slverr-ports`` chooses the
failing lines by the port fold, one on a search path and one on a walk path
for each port, and the DRAM models report the port that actually answered
SLVERR.

The host memory model has a mode (``b_next_cycle``, plusarg ``+fast_b``) that
answers every write in the cycle after its last W beat, the earliest B that
AXI allows, whatever the other host timing knobs say. It counts the
responses it gave that way. ``test-top-ret-race`` logs the cycle of every AW
handshake and, for each pair of batches in one ring, the gap from the
completion record's write to the next batch's first result write. In
``test-top-ret-drop`` the positions after the failed write are dropped by the
specification's rule for write errors. The test allows 1,000 cycles after the
first failed write for records already on their way; a record written later
fails it. Whether a dropped position counts as taken for writing in counter
7 is not fixed, so that test does not compare counter 7.

After a failed result write the scoreboard takes a read's summary to count
the SMEM records that reached host memory and the positions reserved with
them, with the model's flags. The interface specification ("Write errors")
leaves the record counts and flags of such a batch's summaries undefined, so
this check asks more than the specification does. A read whose records were
dropped may then have fewer records than the model with status OK.

In ``make test-top-locate-abort-inflight`` (seed 115) the abort came with
15, 12, 16 and 12 of the 16 reads of ports 0 to 3 in flight, and both rings
completed two batches ABORTED and left six descriptors unfetched. In ``make
test-top-locate-slverr-ports`` (seed 116) ports 0 to 3 answered SLVERR 27,
62, 50 and 33 times, on two or more ports in 8 cycles and on three at most,
and 145 reads and 30 positions ended with MEM_ERROR. In ``make
test-top-ret-fast-b`` (seed 119) all 348 write responses came in the cycle
after their write, over 64 batches on 8 epochs. In ``make test-top-ret-race``
(seed 120) 37 of the 92 pairs of batches had the later batch's first result
write ahead of the earlier completion write, but none came within 16 cycles
of it (167 at the closest), so a completion and a record write in one cycle
is not shown. In ``make test-top-ret-drop`` (seed 118) the eight seeds have
s = 150, five SMEMs were placed before the first failed write and three
after it were dropped with their summaries counting no record, one write
failed, and none of the 1,200 positions was written. In ``make
test-top-cover-epochs-fast-b`` (seed 121) all 8 epochs were open at the abort
and at the first MEM_ERROR summary, and all 343 writes were answered in the
next cycle.

Re-seeding
~~~~~~~~~~

Every batch posted with a nonzero re-seed length gets two more checks on top
of the scoreboard's, which already compares each read's records in order with
the model and checks every position against the text. The first is a
comparison with a second implementation of BWA-MEM's first two rounds
(``kn_bwa.c``, the model document, "Plain BWA-MEM rounds"). A record missing
from both the engine and the model would pass every per-record check, so on
every read that finished OK without LIST_OVERFLOW, RESULT_OVERFLOW or
RESEED_OVERFLOW the read's SMEM records (start, end, k, l, s and the RESEED
flag) must equal the plain rounds' matches as a multiset. A failure names the
batch and read and lists the matches missing and those extra. The second
check runs on every RESEED record that was written, on any read. Among the
read's first-round records there must be a qualifying source, one of at least
the minimum length and the re-seed length with s at most the width, whose
middle lies in the RESEED record. The RESEED record's size must be above the
source's, unless the record starts at that middle (a search whose one-base
start already holds fewer rows than its minimum size emits that start, which
happens on the small test genomes at width 65,535), and must equal a plain
count of its bases in the text of both strands,
and where the base before its start is not an N, the count of the match with
that base added must be below the source's size plus one.

The testbench counts the reads compared, the reads skipped for a status or a
flag, the records compared, the RESEED records checked and found with a
source, and the reads with RESEED_OVERFLOW, and prints them in a ``reseed:``
line at the end of the test. Directed tests read the same counters to see
that their case was compared. Under injected DRAM errors the testbench's own
search follows both rounds, as the scoreboard section describes.

The random SMEM and locate tests take ``+reseed_len=N`` and
``+reseed_width=N`` and then post every batch with re-seeding on. With
re-seeding on, the SMEM test adds one batch of 48 reads without
substitutions, which match once and so give long first-round SMEMs of size 1,
and both tests fail when no read was compared or no RESEED record was seen.

=================================== ==================================================
Test                                What it covers
=================================== ==================================================
test-top-smem-reseed                The SMEM test at re-seed length 28 and width 10
                                    (BWA-MEM's defaults for a minimum length of 19)
test-top-smem-reseed-extreme        The same at re-seed length 1 and width 65,535
test-top-smem-reseed-full           The defaults at full size
test-top-locate-reseed              Two rounds of random locate batches at the
                                    defaults, caps up to 60, no DRAM errors
test-top-locate-reseed-extreme      The same at re-seed length 1 and width 65,535
test-top-reseed-err                 Four batches (exact reads of 40 to 160 bases,
                                    random reads, repeats and a locate job) at the
                                    defaults on the 400 kb genome, with SLVERR on one
                                    line for each of 24 reads that only re-seed
                                    searches read, on four first-round lines, on
                                    four lines that a read reads only after it has
                                    found a RESEED output, and on a 12-mer line. It
                                    counts the reads that end
                                    MEM_ERROR in a re-seed search alone and the reads
                                    that end OK after re-seeds that read no failing
                                    line, and fails if either is zero
test-top-locate-reseed-err          Two rounds of random locate batches at the
                                    defaults with SLVERR on two bucket lines, a
                                    sample line and a 12-mer line
test-top-reseed-err-dropped         Deliberate test bug on a copy: the lines that only
                                    re-seed searches read are answered without SLVERR
test-top-reseed-sweep-summary       The first two batches of the sweep's locate run 1,
                                    whose summaries counted records of other reads
                                    before contexts waited for their summaries to be
                                    taken (see "Re-seed sweep")
test-top-reseed-sweep-summary-off   The same reads with re-seeding off, where the
                                    top-level checker saw a record of a context's next
                                    read beside its summary
test-top-early-free                 Deliberate test bug on a copy: contexts freed as
                                    their summaries leave them must trip the top-level
                                    checker in test-top-reseed-sweep-summary
test-model-bwa                      The plain rounds against the model's plain first
                                    round, the text and the engine-order model
=================================== ==================================================

Re-seed sweep
~~~~~~~~~~~~~

``make probe-reseed-sweep`` (``dv/tb/top_reseed_sweep.mk``, not in CI) runs
the random re-seed test of ``tb_tests_reseed_sweep.svh`` as one SMEM and one
locate run for each of ``SWEEP_SEEDS`` seeds (16 unless given), two at a time,
and ends with one line per run and ``N passed, N failed``. Run n takes a
genome of 20, 40, 100, 200 or 400 kb in turn, plants copies of genome pieces
of 60 to 1,500 bases over 40% of the genome on even n (2 to 12 copies, some
reversed, with up to 3% substitutions), and runs at the small sizes, at 64
contexts and walks, or at full size in turn. Each run posts five batches
that hold every read length from 1 to 320 once in a shuffled order, three
batches of the model's random reads and, on a genome with planted copies, a
batch of reads drawn from them. A quarter of the reads of the length batches
carry Ns, as single bases, a run, or bases standing alone between Ns. Every
batch draws its own minimum length (1, 12, 19 or 40), re-seed length (1, 19,
28, 50, 150 or 320) and width (1, 2, 10, 100 or 65,535), and a locate batch a
cap of 1, 3, 16 or 60 (1 or 3 at minimum length 1). The first batch of a
run and the batch of copies take a re-seed length of at most 28 and a width
of at least 10, so that every run re-seeds. Each batch's
settings and the model's re-seed and RESEED_OVERFLOW counts are printed in a
``sweep:`` line of the log. The scoreboard and the two re-seed checks above
judge every read.

When n mod 4 is 1 the run also compares the counters. Its reads are first
made free of fragments shorter than their minimum length, and the testbench
runs both rounds itself by the rules of the specification (the pending store
of four, the minimum size of each search and its 12-mer rule). Its step and
re-seed counts must equal the model's. Counter 2 must then equal its steps,
counter 3 its bucket lookups (one or two a step, and for locate jobs each LF
step of the walks of every record, re-seed records among them, with two LF
steps of one bucket allowed to share a lookup), the 12-mer and sample line
reads at the ports its lookups, and counters 0, 1, 5 and 7 the descriptors,
summaries, AR handshakes and OK positions, as in ``test-top-counters``.
The random re-seed tests of CI compare no counter, the directed re-seed
tests compare counter 2 alone, and the whole re-seed performance run (not in
CI) requires counter 2 to reach the model's steps and compares counters 5
and 7. Every test compares the summaries' record counts and flags and the
completions' slot and read counts with the model through the scoreboard.

Sweep runs that fail are kept as top-level tests at their own seeds, because
their batches come from the testbench's random draws. A run repeated with
fewer batches keeps every draw before the last batch it posts, and plusargs
can fix every batch's minimum length, re-seed length and width, which is how
``test-top-reseed-sweep-summary-off`` runs the same reads with re-seeding
off. The cases and their reasoning are in ``dv/tb/FAILURES.md``.

The sweep at its 16 seeds took 6,530 CPU-seconds. It ran in two calls,
because the first was stopped after nine runs and the other 23 runs were
then made by name. Of the 32 runs 29 passed. Between them they posted 272
batches at 101 of the 120 settings of minimum length, re-seed length and
width, and the model ran 14,934 re-seeds, up to 139 on one read (locate run
13, at minimum and re-seed length 1, width 10 and cap 3), with
RESEED_OVERFLOW on 50 reads. The scoreboard compared 13,662 reads with the
plain BWA-MEM rounds and found a source for all 24,173 RESEED records. All
eight counter runs passed every counter check. SMEM run 1 counted exactly
the traced 203,788 steps and 304,040 bucket lookups, and locate run 1 the
traced 225,335 steps and 567,138 lookups, within its bound of 460,033 to
567,187. Locate runs 1, 4 and 7, three of the six locate runs on the small
sizes, failed on summary counts that moved between two reads of one batch
(``test-top-reseed-sweep-summary``). A context was freed as its summary left
it, so its next read's first record could reach the result writer ahead of
the summary while the summary waited behind locate records. Contexts are now
freed once the result writer has taken the summary, and the two tests pass,
as do ``make sweep-reseed-locate-4`` (547 CPU-seconds) and ``make
sweep-reseed-locate-7`` (207 CPU-seconds).

The top-level checker's slice rule (a summary is never taken while a record
of its context waits in the record slice) could not tell a record of the
summary's read from one of the context's next read. With re-seeding off it
fired when the summary went first, which was the right order, and with
re-seeding on it stayed silent when the next read's record went first. It now
also asserts that no record of a context leaves its cluster between the
context's summary and the result writer's take of it. ``test-top-early-free``
applies the old release point to a copy
(``dv/tests/cases/early_context_free.patch``) and passes only if
``test-top-reseed-sweep-summary`` then fails with that message. On the copy
the first failures were records of cluster 0, context 1, and cluster 3,
context 3. ``test-ctx-early-free`` runs the same copy through
``test-ctx-summary-taken``, whose bench takes summaries up to 300 cycles late,
and the copy's context 2 sent a step before its summary was taken at cycle 109.

Long runs
~~~~~~~~~

The performance runs take several minutes each, most of it spent after the
window while every batch completes. They join ``make test`` only with
``TOP_LONG=1``, and ``make test-top-long`` runs them alone. ``make targets``
runs ``test-top-target-smem``, ``test-top-target-smem-reseed`` and
``test-top-target-locate``, the same runs stopped once their window closes (the build document, "Target
checks"), and CI runs it on every change. Each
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
test-top-perf-smem-reseed    The SMEM run with re-seeding on at re-seed length 28
                             and width 10, against the same two SMEM targets, with
                             DRAM and bucket reads per step in the window and the
                             share of reads with RESEED_OVERFLOW
============================ =======================================================

On the release commit, ``make test-top-target-smem-reseed`` measured
0.993 bucket reads a cycle on its slowest port (target 0.75) and 3.659
extension steps a cycle (target 1.5), with 1.089 DRAM reads a step in the
window. The model gives RESEED_OVERFLOW on none of the 4,096 reads. The
same window without re-seeding (``make test-top-target-smem``) gave 0.996
and 3.673.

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

Re-seeding in the context bench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The context bench (``dv/units/ctx/``) checks re-seeding at the unit's ports.
Its C model runs each first-round anchor's re-seeds after that anchor's
backward pass, from a pending store of four entries, with the minimum
interval size, containment and 12-mer rule of each search, and gives the
expected records in order with their RESEED flag and the summary with
RESEED_OVERFLOW. The bench drives the re-seed length and width with every
start beat and checks both flags on every record and summary.

The model also checks itself on every read without LIST_OVERFLOW or
RESEED_OVERFLOW. Its records must equal, as a multiset, those of a plain
seeding written apart from it after BWA-MEM's ``bwt_smem1a`` and the first
two rounds of ``mem_collect_intv``, with an unbounded list and no table
start. Every re-seed record must also hold its anchor, carry the interval
that a naive scan gives for its bases, and fall below the search's minimum
size one base to its left. The search from the 12-mer table must give the
same records as the search from one base. Any difference fails the test.

The generated text can hold two planted structures, from base 1,100 of a
text of at least 3,000 bases. In the first, six or seven copies of a tile
each hold a different 40- to 54-base stretch of it, staggered by 5 to 8
bases, so a read of the tile has five or more SMEMs around one anchor that
qualify at the defaults. In the second, a 150-base core is planted once and
its bases 60 to 89 twice more, which is the example of the interface
specification. Reads cut from the core from base 45 with a change at base
40 to 55 and a minimum length of 40 re-seed from the 12-mer table, and those
cut from base 0 have the table start refused for its size.

Each test fails unless its own case was reached, counted only on summaries
and records that matched the model. A read counts as met by a drop or a
reset in a re-seed search when its steps issued so far lie in the step range
the model gives for one of its re-seeds. Every test prints how many finished
reads issued a step count other than the model's, and
``test-ctx-reseed-mix`` fails on any. A 12-mer start taken below the
minimum size gives the same records, so only the step count shows it. That
check assumes the engine also searches fragments shorter than the minimum
length, which the interface specification leaves free.

The bench also watches stage 1 of the context pipeline in every test. A
list entry is read there for a step return in PHASE_BACK and for a retry in
PHASE_BACK_NEXT, and a step return that finds its context in any other phase
while reading the list fails the test. Each test prints how many list reads
of each kind it saw (997,831 by step returns and 59,436 by other events in
``make test-ctx-reseed-mix``). This is the premise on which the waiver of
mutant M065 rests (the document "Mutant survivors").

Three more texts of the model reach what the random text cannot. On a text
of A and T with one C in the middle of its forward strand, C and G occur
once each. A read centred on the C then has a first-round SMEM of size 1,
and its re-seed starts from the C on an interval of size 1, below its
minimum size of 2. Such a search must keep extending while the size holds
and push at the first change, as ``bwt_smem1a`` does. The context unit used
to end the forward pass there with nothing pushed, and its backward pass then
stepped on stale list entries. On ``test-ctx-reseed-rare`` that RTL ended 38
of 60 reads with MEM_ERROR and wrote none of the 31 expected re-seed records.
The forward pass now stops below the minimum size only at a size change, and
the context checker asserts that no backward pass runs on an empty list,
which fired 115 times in that run. A first-round anchor on a base that the
text lacks takes the same path (size 0, below the minimum of 1).
``test-ctx-reseed-absent`` reaches it on a text of A and T alone, where such
a search extends to the fragment end and reports a match of size 0, as
BWA-MEM would.

A text of 65,564 A followed by 32,797 C puts SMEM sizes at the top of the
re-seed width. Reads of 30 A, 29 A and 30 C have sizes 65,535, 65,536 and
32,768, so at width 65,535 the first and last re-seed with minimum sizes
65,536 and 32,769, and the 29-base SMEM does not qualify. Half of the reads
begin with a base that never precedes their run in the text, so their SMEM
is emitted by a failed backward step and its re-seed takes the minimum size
from the pending store. The model sorts suffixes by prefix doubling, since
comparing whole suffixes takes quadratic time on a run this long. We ran
``test-ctx-reseed-wide`` on four deliberately wrong copies of
``kn_ctx_prep``, each a test bug in a copy: a size compare of 16 bits, a
qualification that ignores bit 16 of the size, and a 16-bit sum for each of
the two minimum sizes. Each copy failed on records or summaries.

At re-seed length 320 and width 1, ``test-ctx-reseed-320`` sends exact
320-base reads, which match once and are re-seeded from base 160. Half of
them have their middle in the last 20 bases of the planted 400-base repeat
and their end past it, so the re-seed reports the part inside the repeat
with size 2.

To see that the bench notices a wrong search, we ran ``test-ctx-reseed-mix``
with five deliberately wrong copies of the model, each a test bug and none a
switch in the bench: a store of five, m = s in place of s + 1, containment
kept across the searches of an anchor, pending entries run in reverse order,
and a 12-mer start that ignores m. Each run failed against the context
unit's RTL, the first four on records and summaries, the last on step
counts.

The context checker (``kn_ctx_chk``, bound to every context unit) keeps its
own copy of each context's pending store, so it does not depend on the
store's count. When the decision reports an SMEM of the first round that is
at least the re-seed length long and whose size is at most the width, the
checker appends the SMEM's middle and size to the copy, or notes an overflow
when four entries already wait, and then the state written must carry
RESEED_OVERFLOW. At the end of every backward pass the new state must either
start a re-seed search at the middle of the copy's oldest entry with a
minimum size one above that entry's size, or go on with the first round with
the copy empty. A read that ends OK must leave the copy empty, with
RESEED_OVERFLOW in its summary exactly when the copy overflowed. Every SMEM
record's RESEED flag must match the round it was found in, and while a read's
status is OK the store's own count must equal the copy's. Because the copy
is fed from the decision, an SMEM that joins the empty store and is taken in
the same event, which never shows in the store's count, is checked like
every other.

We planted four one-line faults in copies of ``kn_ctx_decide`` and ran the
context bench on each. Only on the same-event path, a minimum size of s in
place of s + 1 failed ``test-ctx-reseed`` with "context 2 re-seed at 32 with
minimum size 1, qualifying SMEM has middle 32 and size 1", an anchor one base
left of the middle failed it with "context 2 re-seed at 31 with minimum size
2, qualifying SMEM has middle 32 and size 1", and an entry left in the store
failed it with "context 2 goes on with the first round at 64 with 1
qualifying SMEMs not re-seeded". An overflow flag left clear on a full store
failed ``test-ctx-reseed-store`` with "context 1 lost qualifying SMEM [16,67)
to a full store without RESEED_OVERFLOW". The earlier checker, which compared a
re-seed start with the stored head only when the store's count showed an
entry, printed nothing on the first fault, and only the record comparison
caught it. ``test-ctx-reseed-same-event`` keeps that fault as a
deliberate test bug (``dv/tests/cases/reseed_same_event_size.patch``, run
through ``dv/tb/test_bug.sh``) and passes only if the patched copy fails
``test-ctx-reseed`` with the checker's message.

=========================== ==========================================================
Test                        What must happen
=========================== ==========================================================
test-ctx-reseed             Length 28, width 10, minimum length 19 on SMEM and locate
                            reads, a quarter of them from the tile and core: re-seed
                            records seen
test-ctx-reseed-mix         Fields drawn per read (off, the defaults, length 1 and
                            width 65,535, a length below the minimum length, length
                            320, random): re-seed records, and re-seeds from the
                            12-mer table. Nothing is offered for 16 cycles after
                            reset, and neither unit may report busy in them
test-ctx-reseed-extremes    Length 1 and width 65,535: re-seed records and
                            RESEED_OVERFLOW
test-ctx-reseed-store       Every SMEM read from the tile or core at the defaults:
                            re-seed records and RESEED_OVERFLOW
test-ctx-reseed-homopolymer Runs of A against a 300-base run at length 1 and width
                            65,535: LIST_OVERFLOW raised in a re-seed search
test-ctx-reseed-errors      Step and 12-mer line errors as in test-ctx-smem-errors:
                            a MEM_ERROR from a step of a re-seed search and an error
                            from its 12-mer line
test-ctx-reseed-abort       512 contexts, one of two rings dropped at cycle 20,000:
                            the drop meets a read in a re-seed search
test-ctx-reseed-reset       16 contexts, reset at cycle 3,000 and traffic from the
                            first cycle after it: the reset meets a read in a re-seed
                            search
test-ctx-reseed-reset-store 16 contexts, every SMEM read from the tiles and core at
                            the defaults, reset at cycle 5,000: the reset meets
                            qualifying SMEMs waiting in the pending store
test-ctx-reseed-abort-store The same reads with one of two rings dropped at cycle
                            8,000: the drop meets qualifying SMEMs waiting
test-ctx-reseed-full        512 contexts at the defaults with 3,000 reads: re-seed
                            records and RESEED_OVERFLOW
test-ctx-reseed-same-event  The same-event m = s fault on a copy: the context
                            checker must name the wrong minimum size
test-ctx-reseed-rare        A and T with one C, reads centred on the C at the
                            defaults: re-seed records of size 1, below the search's
                            minimum size
test-ctx-reseed-absent      A and T only, a C in the middle of each read, at the
                            defaults: first-round records of size 0
test-ctx-reseed-wide        Runs of A and C at length 28 and width 65,535: first-round
                            records of size 32,768, 65,535 and 65,536 and re-seed
                            records of size 32,769 and 65,536
test-ctx-reseed-320         Exact 320-base reads at length 320 and width 1: re-seed
                            records
test-ctx-summary-taken      Four contexts whose summaries the result writer takes up
                            to 300 cycles late: no context sends a lookup, step or
                            record before its summary is taken
test-ctx-early-free         The same on a copy whose contexts are freed as their
                            summaries leave, which must fail that check
=========================== ==========================================================

The decoder bench checks the new descriptor rule and the two fields on the
start stream. ``test-dmardec-reseed-directed`` posts every bad pair (a
length of 321, 512 or 0xFFFF, a width of zero with a length, a width without
one, and a count job with either field) and the good edges (1 and 65,535, 320
and 1, 28 and 10, and zero for every job), and compares each read's start
header with the descriptor. ``test-dmardec-reseed-random`` turns re-seeding
on in about half of its random batches and gives about a third of them a bad
pair.

Every error of a faulted ring must still reach the error unit.
``test-dmardec-fault-events`` posts three descriptors on one ring and fails
the first two fetches, holding the second back until the first is reported.
It then writes PROD on the faulted ring and checks the DMA's RING_FAULT
events after each write. A doorbell that takes PROD - CONS past the ring
size gives one event, and none follows for 100 cycles while the count stays
there with no new doorbell. A second doorbell with another PROD still past
the size and a write of the same PROD again must each give one more. A
write back to exactly the ring size gives none, and a later overflowing
doorbell gives one again. A second ring takes PROD past its size while
disabled with no event, and faults with one event when it is enabled. Each
step waits for its event before the next, so at the end the faulted ring
must have exactly six DMA events and the second ring one, beside a decoder
RING_FAULT event for each of the three batches. The bench stands in for the
register file, so every PROD write it makes comes with a one-cycle
``ring_doorbell`` pulse, and it checks that the DMA sees as many pulses as
writes. The directed and random tests hold every DMA and decoder event to
the same rule, with an event owed where the overflow level rises and at
every doorbell while it is high.

``test-dmardec-doorbell-events`` takes a four-entry ring with CONS at 2 to
PROD 156 and then 348, and writes 348 again, so each doorbell that finds the
count already past the size must give its own RING_FAULT event. Doorbells in
range and at a full ring give none, one past a full ring and a wrap below
CONS give one each, and two doorbells in consecutive cycles give one or two.
A doorbell on a disabled ring gives nothing until the ring is enabled. SIZE
changes only while the ring is disabled, so a smaller size faults the ring
at its enable and a larger one ends the overflow. Doorbells on three
overflowing rings and a disabled fourth in one cycle give exactly one event
on each of the three (the register file takes one write a cycle, so this
tests the DMA's port rather than a reachable case), and the faulted ring
fetches no further descriptor and keeps its CONS. In every test of the
bench the monitor also requires each DMA event to come two or more cycles
after a fetch error or an overflow and within ``RINGS + 1`` cycles of it,
and compares the DMA's overflow level with the bench's in every cycle. A
fetch error is timed where its last beat leaves the DMA's read-data skid
buffer.

The register file's testbench (``test-hostret-regs``, ``-s2`` and
``-strobes``) counts the ``ring_doorbell`` pulses of every ring. Each PROD
write that enables byte 0 or 1 must give exactly one pulse on its ring, in
the cycle in which ``ring_prod`` first shows the new value, a write of the
same value included. PROD writes with strobes 1100 or 0000, writes to the
other ring registers, CLEAR and reset must give none, and a monitor fails
the test when ``ring_prod`` moves without its ring's pulse or CLEAR, or a
pulse lasts two cycles. Forty PROD writes with random rings, data, strobes
and channel order keep their own expected counts.

A containment test that kept the read's last output would drop nearly every
re-seed match and raise no flag, and a model written from the same words
would agree with the design. ``test-top-reseed-keep-last`` shows that the
comparison with the plain rounds catches it. It copies the design and the
model, applies the same deliberate test bug to both
(``dv/tests/cases/reseed_keep_last.patch``: the context unit clears its
containment flag only at first-round anchors, and the model keeps its last
output across the searches of a read), and runs ``test-top-reseed-s1`` on the
copy through ``dv/tb/test_bug.sh``. The test passes only if that run fails
with the multiset mismatch and with no in-order mismatch against the model.
Run on the re-seeding RTL, the copy failed on the S1 read with
``[60,90)`` size 3 RESEED missing.

An engine that drops the SLVERR of a bucket read in a re-seed search gets
correct data, because the DRAM model returns the line with the error, so it
writes the model's records and ends the read OK. The earlier scoreboard took
either status for every read whose first round read no failing line, and
only ``test-top-reseed-slverr`` looked at one such read.
``test-top-reseed-err-dropped`` runs ``test-top-reseed-err`` on a copy whose
DRAM model answers the lines that only re-seed searches read without SLVERR
(``dv/tests/cases/reseed_err_dropped.patch``), which is what that engine sees
at its ports. The test passes only if the copy fails with a read that should
have ended MEM_ERROR, and with no mismatch between the testbench's search and
the model.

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
A RESEED record accepted                     ``reseed_cg`` bin record; every re-seed
                                             test
A record of a read with RESEED_OVERFLOW      ``reseed_cg`` bin store_full;
                                             test-top-reseed-overflow (fails if none)
A RESEED record with positions               ``reseed_cg`` bin locate;
                                             test-top-reseed-result-overflow
                                             (fails if none)
A read ended ABORTED whose last written      ``reseed_cg`` bin abort;
record is a qualifying first-round SMEM      test-top-reseed-abort (fails if none)
A read ended ABORTED while a re-seed search  ``reseed_abort_running`` in
runs, and while qualifying SMEMs wait in     ``kn_ctx_chk``, ``reseed_abort_waiting``;
the pending store                            make coverage (test-top-reseed-abort,
                                             test-ctx-reseed-abort-store)
A read ended by a DRAM error (MEM_ERROR or   ``reseed_dram_error_running``,
FORMAT_ERROR) while a re-seed search runs,   ``reseed_dram_error_waiting``;
and while qualifying SMEMs wait              make coverage (test-ctx-reseed-errors)
A reset while a re-seed search runs, and     ``reseed_reset_running``,
while qualifying SMEMs wait                  ``reseed_reset_waiting``; make coverage
                                             (test-ctx-reseed-reset, -reset-store)
============================================ =========================================

The re-seed bins are sampled by the scoreboard for every SMEM record it
accepts, in batches with re-seeding on. The abort bin stands for an abort
during a re-seed as far as the ports show one: the read ended ABORTED, and
the last SMEM record it wrote qualifies, so the abort came after that SMEM
entered the pending store and before anything after it was written. Whether
its re-seed search was still waiting or already running is not visible
there, so the context checker counts both from its own copy of the pending
store (see "Re-seeding in the context bench"). A read counts as ended during
a re-seed search when its summary leaves while the search's round bit is
set, and with entries waiting when its summary leaves while the copy holds
an entry. A reset counts at its first edge, while the copy still holds the
state from before it. Only ``make coverage`` judges these six points.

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
the properties as immediate assertions. The same properties are checked again
in simulation by the bound checkers in ``rtl/chk/``, as concurrent assertions
in the ``kn_*_props.sv`` files and as clocked immediate checks in the ready
store's checker (``kn_ready_lists_chk``). They are bound to every instance,
so each one is also checked in every test that builds the module. Most harnesses use ports only. Where a property is about a count
or a bit that never reaches a port, the harness reads it by its name in the
RTL, the same name that its bound checker uses: the cache bank's MSHR view and
data-stage decision (``mshr_valid``, ``mshr_keys``, ``p2_merge``,
``p2_allocate``, ``p2_direct``, ``p2_walk``, ``p2_slot_reg``), the result
writer's ``settled`` and ``retire_fire``, the request path's per-port
``used_reg`` and ``entries_reg`` with ``head_take`` and ``side_go`` (and, in
its wait proof, ``credit_reg``, ``wait_reg``, ``gate_reg`` and the room
registers), and one stage register of the occurrence lane for a cover.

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
                 lane instead. Places are taken only on ports open the cycle
                 before, at most ``KN_PICK_PLACES`` a cycle a port, each
                 place is used by exactly one lookup (a pair's included), and
                 none is left when no request is open. With ``busy`` low,
                 nothing was in flight a cycle before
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
creq-places      ``kn_cluster_req`` with the shipped 20-place queues. Each port's count
                 of entries plus reservations stays within 0 and the depth,
                 and the queue's entries never exceed it, so no queue
                 overflows. The count equals, exactly, the picks reported on
                 ``rsv_count`` and not yet given back or used, plus the cache
                 reads waiting, plus the reads in the queue, so every pick is
                 counted once and leaves once, by a release or by its read.
                 ``port_open`` is high exactly when the count plus
                 2 x ``KN_PICK_PLACES`` stays within the depth less one, and
                 bit m of the side room exactly when the count plus m does. A
                 side read enters a port alone, and only while the count
                 plus ``rsv_count`` stays within the depth less one, and a
                 side read with room waits while another of its source goes
                 only when both paths carry a read or the other source has
                 its port's turn. ``picks_waiting`` is free. The held bit
                 clears in the cycle after the port is open, the credit
                 stays within 2 x ``KN_PICK_PLACES`` and is zero while the
                 gate is set, and a side read that enters under the gate
                 leaves the port open
creq-pick-wait   ``kn_cluster_req`` with 20-place queues, a full proof by
                 k-induction. While picks wait for a closed port, its
                 queue hands at most 27 reads to its two-entry output
                 buffer before the port opens. The interface
                 specification ("Held DRAM port") counts the reads that the
                 DRAM port takes, of which this allows 29, so its bound of
                 27 is asserted in simulation only. The place count and its registers, the credit
                 and the gate are proved with it as lemmas, and so is the
                 sum that bounds the wait (below)
ready-lists      ``kn_ready_lists`` with 4 entries, 2 lists and 2 data bits
                 (one and two read copies), by k-induction: nothing is lost
                 or duplicated, a head carries the data pushed for its id,
                 and the count equals the entries held. The bounded
                 ``-bounds`` task adds the refill, order and bypass bounds of
                 the library document
ret-epoch        ``kn_ret_epoch`` with 2 epochs, driven as the result writer
                 drives it: up to 3 reads a batch, records that reserve one
                 or two slots while a summary of their batch is still to be
                 placed, each slot returned once as a written or dropped
                 position, one response a write. A settled epoch has reads
                 plus slots equal to responses plus dropped positions, a
                 quiet epoch is settled exactly when that holds, and a
                 completion record's OK count equals the summaries placed
                 OK. ``ret-reuse`` takes one read and one slot a batch, so
                 that it reaches the next batch of an epoch number whose
                 count was updated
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
  requester's parity, with free data and error. The open bits are free, and
  the age limit is one cycle.
- ``kn_occ_lane``: a table entry is written only while it is free, and a
  pair names a partner walk that has no partner result owed; the cache
  returns each line that an entry owes once, in any order, from the cycle
  after the write, with free data and error, and the ``PRIMARY`` row of a
  bucket that holds it carries code 0. ``PRIMARY`` and C are free
  constants.
- ``kn_occ_update``: every input is free in every cycle.
- ``kn_ret_epoch``: allocation of a free epoch, release of a settled one, one
  setup per allocation with its room row written four cycles later; one
  placed item a cycle, summaries and reservations only after the room row;
  no reservation in the cycle of a room-row setup; a count read returns the
  row as it was before a write in that cycle; drops only while the drop
  queue has room; write errors, ring drops and lookups free. A reset is held
  in the first cycle only, so no proof covers a reset in the middle of a
  batch.
- ``kn_cluster_req``: the harness picks up to ``KN_PICK_PLACES`` places a
  port a cycle, only while ``port_open`` is set, and reports them a cycle
  later, as ``kn_occ`` does. A side stream carries lines of its own port. A
  release or a new cache read spends a pick held on its port; offers hold
  until taken. Lines take four values, one a port. The wait proof drives
  the same contract with the tags tied to zero. ``picks_waiting`` and the
  port's ``m_port_ready`` are free there, and no fairness is assumed of
  either, because the wait is counted in reads of the queue: a port that
  takes nothing adds nothing to it. For the same reason a bank that holds
  its reservations for ever stops the count rather than breaking the bound.
  The harness's picks waiting stand for those of ``kn_occ_pick``, which may
  report any closed port, so the proof holds for whatever ``kn_occ_pick``
  reports as long as its picks keep the contract above, which
  ``occ-lookup`` proves to depth 10 and the bound checkers assert in
  simulation.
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

The figures below come from the formal step of the release CI run (``make
formal`` with four proofs at a time). CPU is the user and system time of the
proof and every step under it. Each line's assertions also run in the
simulations named beside it, because the checker is bound to every instance
of the module. The four ``creq-`` lines were measured apart, two tasks at a
time on a loaded machine (``make formal-creq-places formal-creq-places-cover``
and the same for ``creq-pick-wait``), after the place proof moved to 20
places; at 14 places the release run gave 24 and 5 CPU-seconds.

================= ======= ===== ======== ======== ======= ==========================================
Proof             Mode    Depth Result   Wall (s) CPU (s) Simulation with the same assertions
================= ======= ===== ======== ======== ======= ==========================================
fifo-flops-3      full          pass     4        4       ``test-lib-fifo`` and every other test
fifo-flops-4      full          pass     3        3       as ``fifo-flops-3``
fifo-ram          full          pass     80       79      ``test-lib-fifo``, ``test-lib-fifo-macros``
fifo-ram-head     full          pass     21       22      as ``fifo-ram``
skid              full          pass     1        1       ``test-lib-skid`` and every other test
rr-arb-3          full          pass     0        1       ``test-lib-arb`` and every other test
rr-arb-4          full          pass     1        1       as ``rr-arb-3``
mport             bounded 15    pass     37       37      ``test-mport-*`` and the top-level tests
mport-cover       cover   15    pass     4        4
ret-order         bounded 16    pass     25       27      ``test-hostret-ret*`` and the top-level tests
ret-order-cover   cover   16    pass     19       19
ret-settled       bounded 20    pass     58       59      as ``ret-order``
ret-settled-cover cover   20    known    36       39
ret-epoch         bounded 15    pass     4        3       ``test-hostret-ret*`` (``kn_ret_epoch_chk``)
ret-epoch-cover   cover   15    pass     4        4
ret-reuse         bounded 23    pass     32       32      as ``ret-epoch``
ret-reuse-cover   cover   23    pass     67       66
occ-lookup        bounded 10    pass     84       88      ``test-occ-*``, ``test-rsv-*`` and the top-level tests
occ-lookup-cover  cover   10    pass     40       40
occ-lane          bounded 14    pass     8        8       as ``occ-lookup``
occ-lane-cover    cover   14    pass     9        10
occ-update        full          pass     7        6       as ``occ-lookup``
occ-update-cover  cover   6     pass     1        1
creq-places       bounded 16    pass     52       43      ``test-creq-*`` and the top-level tests
creq-places-cover cover   16    pass     14       9
creq-pick-wait    full    4     pass     32       20      as ``creq-places``
creq-pick-wait-   cover   16    pass     35       23
cover
ready-lists       full    3     pass     14       14      ``test-lists-*`` and every test
ready-lists-two-  full    3     pass     16       17      as ``ready-lists``
reads
ready-lists-      bounded 16    pass     30       30      as ``ready-lists``
bounds
ready-lists-      cover   16    pass     2        2
bounds-cover
walk-bank         bounded 13    pass     4        5       ``test-walk-*`` and the top-level tests
walk-bank-cover   cover   13    pass     3        3
ocache-bank       bounded 13    pass     48       49      ``test-ocache-*`` and the top-level tests
ocache-bank-cover cover   13    pass     15       15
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
                  known failure after runs to cycles 23 and 24)
ret-epoch         count read beside its own row write (8), epoch set up
                  again (9), response and drop counted together (10),
                  release with reads (11), release with slots and with a
                  drop (12), release with two reads, two slots, a drop and a
                  written position (14)
ret-reuse         set up again after a batch with count updates (13), that
                  batch settled (21) and released (22)
occ-lookup        LF pair (3), aged step (6), both banks, LF lookup and a
                  step moved to its other port's list (7), step lookup (8),
                  the aged step's lookup and a two-bucket step's low half
                  (9)
occ-lane          two halves of one step on consecutive cycles (3), LF result
                  (7), partner result (7), one-bucket step result, error
                  result, and a step and an LF result together (10),
                  two-bucket step result (11)
occ-update        result, failed result, results on consecutive cycles (4)
creq-places       most places, reservation, side read (2), consumed,
                  release, side reads on two ports, two cycles of six picks
                  and the gate opening to picks (3), side read waiting with
                  room (4), last place taken by a side read (5), port full,
                  port reopened, port read, a side read held back by the
                  gate and one entering on credit while picks wait (6),
                  queue full of entries (15)
creq-pick-wait    a side read entering on credit while picks wait (6), a
                  pick wait of 8 reads, the port opening after it and a
                  side-read wait of 8 reads (13)
ready-lists       take, move, bypass, refill, reset with entries held, push,
                  take and move on one list, three departures in a row and
                  a full store, all by cycle 6
walk-bank         LF step, sample read, walk record, the followed walk's
                  record and all slots busy (6), a slot reused (7)
ocache-bank       MSHR allocated (4), line read and merge (5), direct read
                  and fill (6), hit and target answer (12)
================= ========================================================

The harness of ``ret-order`` and ``ret-settled-cover`` never drives a
dropped position, so the result writer's drop wait limit, which acts only on
one, is not exercised there.

A whole ``make formal`` run passes every task but the listed known failure
in about three minutes of wall time at four jobs, bounded below by the
longest task (``fifo-ram``), and the build document, "Run time", gives its
CPU time.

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
so k-induction closes at depth 5. ``creq-pick-wait`` closes at depth 4 with
its lemmas. While picks wait, each read lowers the port's count by one, a
side read raises it by one only by spending a unit of credit, and the
places picked as the port closed are added once to the count and once to
the credit. So the count of reads, plus the port's count, twice the places
reported and the credit, never exceeds 20 + 12 = 32 while the port stays
closed, and the port's count is at least 5 then (it was 8 or more a cycle
before, and one read and two releases lower it by 3 at most), which leaves
27 reads. The proof gives an upper bound only: bounded runs of the same
harness reach a wait of 21 reads at cycle 26 and none above 26 reads within
40 cycles. To show that the proof can fail, two faults were planted in copies
of the RTL, as deliberate test bugs. With the credit limit one higher, the
``pick`` task fails induction and a bounded run (``abc bmc3``) of the same
harness gives a counterexample at step 6, where the credit reaches 13. With
the gate dropped from the side room, so that side reads take every place
that reads free while picks wait, the sum fails at step 19, and with the
lemmas taken out of the harness the 27-read bound itself fails at step 33.
The bound checkers catch the second fault in simulation too: on that copy
``test-creq-full`` reports "port 1 picks waited 14 reads at 20 places" and
``test-creq-last-place`` "port 0 picks waited 25 reads at 8 places"
(``kn_cluster_req_props``). The other unit proofs are bounded, because
a full proof did not finish in 15 minutes (``mport``, ``occ-lookup`` and
``walk-bank`` were tried with property-directed reachability first, and
``creq-places`` at 20 places ran 400 s with it without a result and
failed k-induction at depth 12 on the count equality, ``ret-order`` was too
large to try, ``ocache-bank`` reached frame 13 without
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
  queue filled by entries, at the shipped 20 places.
- The side-read wait bound (30 reads of the port) is not proved. The wait
  harness asserts it with ``-D KN_PROOF_SIDE_WAIT`` (task ``side`` of
  ``kn_cluster_req_wait.sby``, not in ``make formal``). Unlike the pick
  wait, it depends on the side-read arbitration across ports, paths and
  sources, for which we have no inductive lemma. k-induction fails on the
  counter. Property-directed reachability ran 300 s without a result, also
  with the other seven side streams held idle, and 900 s with the bound of
  one side stream alone asserted. A bounded proof below about 31 cycles
  cannot reach 30 reads at all, and ``abc bmc3`` had not passed cycle 22
  after 400 s. The bound stays checked in simulation
  (``kn_cluster_req_chk``, ``test-creq-headroom``).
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

``make coverage`` measures line and branch coverage of the shipped RTL and
checks the test plan's cover points. It runs the unit tests and a short list
of top-level tests under Verilator with ``--coverage-line --coverage-user
--coverage-per-instance``, assertions on and every bound checker of the
bench, and merges the runs with ``verilator_coverage``. Each test is run by
its own ``make test`` rule in a second make, whose ``SIM_TEST`` builds the
bench with ``dv/coverage/cov_test.sh`` and runs it in
``build/coverage/test/<name>/``, so a test passes or fails here as it does in
the simulator. ``dv/coverage/cov_report.py`` then judges the merged data.

The run fails when:

- a test fails or times out, or passes without coverage data (a test in
  ``dv/coverage/known_failures.txt`` is reported, and does not fail it);
- lines or branches of the shipped RTL, as a whole or of one unit, fall
  under 90%;
- a cover point is missed, or a FIFO instance is neither filled nor listed as
  never full;
- a line of the data or of a test's cover counts cannot be parsed, a report
  is missing, or an exclusion no longer matches;
- a program that it calls is missing (``dv/coverage/check_tools.sh``).

It ends with one line that starts ``coverage: PASSED`` or ``coverage:
FAILED`` and gives the line and branch figures, the cover points hit, the
test counts, and the run's wall time, CPU time and load average, which GNU
time takes over the inner make and the report together.

``build/coverage/report/`` holds ``summary.txt`` (the figures per unit and
the cover points), ``files.txt`` (the figures per file), ``missed.txt``
(every missed line and branch), ``fifos.txt`` (every FIFO instance and the
test that filled it) and the annotated sources. ``make coverage-report``
judges the runs in ``build/coverage`` again. ``make coverage-all`` runs every
test under the same rules, about six CPU-hours, and is not part of CI.

Test list
~~~~~~~~~

CI gives ``make coverage`` about 50 CPU-minutes and 12 minutes of wall time
on eight cores. A top-level build costs about 7 to 8 CPU-minutes and a
top-level run about one and a half, so the list is chosen for what each test
reaches and not for completeness. Every listed top-level test but
``test-top-locate-rready-one`` uses ``TB_SMALL``, so they share one build,
and each unit bench is built once and shared by every listed test with the
same defines.

Every top-level test is in the list for a cover point or a path that no
other listed test reaches:

=============================== ==================================================
Test                            Why it is in the list
=============================== ==================================================
test-top-cover-stall            Holds the host and DRAM channels, so it fills
                                FIFOs of the top level behind them, and hits
                                all_ids_taken, all_mshrs_taken and the printed
                                host counts in the engine as a whole
test-top-cover-epochs           Opens every epoch before an abort and a
                                MEM_ERROR summary across the engine, and is the
                                first to fill the context units' lane queues
test-top-reset                  reset_traffic_then_access, which only the top
                                level can reach, and a reset of every unit in
                                mid-traffic
test-top-locate-cap             smem_cg cap_exact (an SMEM whose size equals
                                the cap), sampled by the scoreboard only
test-top-locate-palindrome      smem_cg palindrome, sampled by the scoreboard
                                only
test-top-smem                   smem_cg end_at_n and end_at_read_end, and the
                                SMEM passes at three minimum lengths
test-top-reseed-overflow        reseed_cg record and store_full
test-top-reseed-result-overflow reseed_cg locate, and a RESULT_OVERFLOW on a
                                RESEED record
test-top-reseed-abort           reseed_cg abort
=============================== ==================================================

The unit tests are those of one build per bench:

============================== ============================================ =====================
Bench (build)                  Tests in the list                            Reaches
============================== ============================================ =====================
tb_occ (``OCC_CONTEXTS=4``)    test-occ-4-seed                              kn_occ, counts across
                                                                            2^32, sentinel_row,
                                                                            bucket offsets
tb_ctx                         test-ctx-count, -errors, -reset,             kn_ctx, kn_kmer,
                               -kmer-start, -reseed-errors                  reseed_dram_error_*
tb_walk                        test-walk-drop, -limit, -samples             kn_loc_walk,
                                                                            sample_straddles_*,
                                                                            walk_two_lf_steps
tb (cache)                     test-ocache-xstart                           kn_ocache,
                                                                            all_mshrs_taken
tb_ret                         test-hostret-ret, -ret-abort-many            kn_ret, kn_err, every
                                                                            status_cg bin,
                                                                            result_area_overflow
tb_host                        test-hostret-regs-strobes                    kn_host
tb_dmardec                     test-dmardec-directed, -random-s3,           kn_dma, kn_rdec
                               -fault-events
tb_mport                       test-mport-random                            kn_mport
tb_mport (``TEST_EXHAUST``)    test-mport-exhaust                           all_ids_taken
tb_contig                      test-contig-random                           kn_loc_contig,
                                                                            seed_crosses_*
tb_creq                        test-creq-random                             kn_cluster_req
tb_ctx (``CTX_MID_SIZE``)      test-ctx-mid, -reseed-reset,                 the context start
                               -reseed-reset-store                          queue, 12-mer return
                                                                            and request queues,
                                                                            reseed_reset_*
tb_walk (``WALK_WALKS=4``)     test-walk-small                              walk bank done and
                                                                            LF queues
tb_lib_ram (with macros)       test-lib-ram-macros                          the macro tiling of
                                                                            the RAM wrappers
============================== ============================================ =====================

Within a bench we kept a test only if it reaches a line, branch, cover point
or FIFO fill that no other listed test reaches, judged from each test's own
data in the coverage run below. That left out the SMEM tests of the context
bench (the other listed context tests reach all of their lines and
branches, and together they cost four CPU-minutes), six of the nine walk
tests, two of the four DMA and decoder tests, ``test-hostret-regs``, ``-s2``
and ``-ret-s2``, ``test-ocache-small`` and ``-small-top``, five of the six
library benches (each a build of about 40 CPU-seconds, whose code the other
benches also run), and ``test-occ-4``, which adds one branch for
72 CPU-seconds. The variants that
only change sizes or rates (the full-size context build, ``test-ocache-mid``,
``-full`` and the rate runs, the other five occurrence builds,
``test-hostret-ret-full``, ``-ctx2`` and ``-cl4``, the other port and
cluster request builds and the contig size variants) each need a build of
their own and are left out. ``make test`` still runs every one of them in
the simulator.

Four re-seed tests of the context bench, ``test-ctx-reseed-errors``,
``-reseed-reset``, ``-reseed-reset-store`` and ``-reseed-abort-store``, are
in the list for the context checker's cover points, and run in builds that
the list already has. The reset of ``test-ctx-reseed-reset`` meets a running
re-seed search but no waiting entry, and that of ``-reseed-reset-store`` the
reverse. ``test-top-reseed-abort`` ends reads during a running re-seed search
only, so ``-reseed-abort-store`` drops a ring while entries wait. The
context bench's own abort test would need the full-size build. On this list
``make coverage COV_JOBS=2`` hit all six points (4, 1, 49, 15, 1 and 1 hits
for abort, DRAM error and reset, each running and waiting), with lines at
99.8% and branches at 99.7%. That run was made before the two ``-store``
tests joined the list, which were then run alone under the same rules and
judged with the others by ``make coverage-report``. The first run took
39 CPU-minutes at two jobs (load 15 to 20), and the two tests add
11 CPU-seconds.

The top-level error tests (``test-top-desc-fault``, ``-cpl-write-error``,
``-err-result-write``, ``-err-read-data``, ``-cover-format``) and
``test-top-locate-boundary``, ``-sample-edge`` and ``-overflow`` were in the
first list. The result writer's bench already reaches every status code,
``result_area_overflow`` and both epoch points, and the walk and contig
benches reach the sample and seed points, so they were dropped before they
ran.

FIFO instances
~~~~~~~~~~~~~~

``fifo_full_each`` asks that every FIFO instance be full once. With
``--coverage-per-instance`` Verilator keeps one count per instance, and
``cov_report.py`` judges the instances of the top level (``tb.dut`` at the
``TB_SMALL`` size). An instance counts as filled when a top-level run fills
it, or when a unit bench fills the FIFO at the same place below the unit
(``BENCH_PLACES`` in the script names each bench's unit and its instance in
the top level), so a fill of ``g_cross[0].u_cross_queue`` in the occurrence
bench counts for that queue in every cluster. Some FIFOs cannot fill,
because their producer holds back what would fill them. Each of those has a
``never_full`` assertion in ``rtl/chk/kn_fifo_room_chk.sv``, which every
top-level simulation binds (the unit benches' file lists name their own
checkers and do not), and a row in the exclusions:

================================ ==============================================
Instance                         Why its producer cannot fill it
================================ ==============================================
``*.u_ctx.free_queue``           The spare register takes the head whenever it
                                 is empty, so at most CONTEXTS - 1 freed
                                 contexts wait in the queue
``*.u_mport.free_list``          The two-entry token buffer takes the head
                                 whenever it has room, so two of the TOKENS
                                 read IDs are in it before the list holds the
                                 rest
``*.bank.inject_fifo``           Every fill holds one of the FILLS fill-buffer
                                 entries, and the tag stage takes a waiting
                                 fill in every cycle with room in the
                                 line-write queue, so while fills wait here
                                 the queue's claims hold at least four entries
``*.event_pick.*.retry_queue``   A parity's contexts are picked only in that
                                 parity's cycles and retry six cycles later,
                                 so while all but one wait here no other event
                                 of the parity is pending and the head leaves
                                 at once
``*.u_bank.u_finished_samples``  A walk has one request open, so while every
                                 slot's sample waits here no LF answer comes
                                 and the head leaves
``*.u_contig.meta_fifo``         A walk enters every other cycle at most and
                                 stays 42 cycles (48 at 65,536 contigs), so
                                 24 at most wait here
``*.bank.chain_fifo``            A closed chain keeps its fill-buffer entry (one
                                 of FILLS) until its last target leaves, and
                                 the walker takes the head chain whenever it
                                 holds none, so the chain being walked is never
                                 in the FIFO
``*.u_ret.completion.free_list`` The two waiting registers take the head
                                 whenever one of them is empty, so the list
                                 never holds all EPOCHS epochs
================================ ==============================================

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` is the only place where RTL leaves the
figures. A line row gives the file, the text of the line and the reason no
test can reach it. The text must stand exactly once in the file, so a row
follows its line when code above it moves and fails the run when the line is
changed or gone, which is how the rows are kept current. Every point on the
line leaves both figures, and a function header takes the whole function.
The line rows are the RAM wrappers' tiling functions and ``kn_count_sum``'s
``counter_width`` and ``counter_first``, all of which run only at
elaboration, and the default arm of ``kn_host``'s ring register read, whose
case lists every word offset of the ring block.

A FIFO row gives ``fifo_full_each``, the instance's path below ``kn_top``
with ``*`` for any text (``*.u_ctx.free_queue`` takes the queue of every
cluster), and the reason. It must match one instance at least, and the run
fails if a matched instance was filled. The paths are instance names, which
the RTL keeps when code moves.

FIFOs that can fill but that no listed test fills are listed in
``dv/coverage/fifo_misses.tsv`` with the reason and the number of instances
each row takes, and the point is then reported as a known miss. The run
fails when an instance is neither filled, asserted nor listed, when a row
matches no instance, or when a listed instance was filled.
``test-top-locate-rready-one`` is in the list to drop DRAM RREADY
(``dram_rready_low``) and fill the four fill queues of the cluster that walks
its read. It is the first half of ``test-top-locate-rready``, at 64 contexts
and walk slots a cluster, so it has a build of its own, and its rule is not
in ``TOP_TESTS``, because ``make test`` runs the whole test.

Builds
~~~~~~

Verilator inlines every task at each of its calls, so the testbench's
initial block becomes one C++ coroutine that holds the code of every test in
the build (about 1.6 million lines with every top-level test). ``trim_tb.py``
therefore copies the top-level testbench into the build folder with the
``+test=`` dispatch arms of the listed tests only, read from the rules in
``dv/tb/*.mk``. In ``make coverage-all`` it keeps one of four hash groups of
the tests per define set instead. More measures keep a build short:

- ``dv/coverage/coverage.vlt`` turns coverage off in the testbench's own
  files and in the unit benches, so only the RTL, its checkers and the cover
  points are instrumented. ``tb_cover.svh`` and ``rtl/chk`` keep theirs,
  because the cover points live there.
- Verilator names a source by the path it was given, and the unit benches'
  file lists reach the RTL through ``dv/units/<unit>/../../../rtl``, which
  the bench pattern of ``coverage.vlt`` would match. ``flat_list.py``
  therefore writes each file list out with absolute paths first.
- ``cov_test.sh`` moves every file that holds a testbench initial block to
  the run-once class list, which is compiled at -O0, while the model is
  compiled at -O1. The unit benches are compiled at -O0, since their runs
  take seconds.
- The top-level model's fast-path code (the classes compiled at -O1) goes
  to clang where it is installed, because clang compiles it faster than
  g++. The run-once code stays with g++, which is the faster of the two at
  -O0 on the initial blocks.
  ``check_tools.sh`` prints which compiler took the fast path, and
  ``COV_TOP_CXX`` names another one (set empty, g++ builds everything).
  CI installs clang, and without it the build is the same, only slower.
- Verilator's runtime library (``verilated.cpp`` and the rest) is compiled
  at -O1 once for every build with the same compile line, in
  ``build/coverage/build/runtime/``, and copied into each build. The C
  sources of the unit benches are compiled once in the same way.
- At most ``COV_BUILD_SLOTS`` builds (3) run at once, each with
  ``COV_COMPILE_JOBS`` compiler jobs (3), whatever the number of make jobs
  (``COV_JOBS``, 8).

Each run starts every variable, testbench included, from a random value drawn
from the test's seed (``+verilator+rand+reset+2``), where the simulator
randomizes only the module under test. A run is limited to ``COV_RUN_CPU``
CPU seconds (900), with a wall-clock limit of ``COV_RUN_TIMEOUT`` (7,200 s)
behind it that only stops a run which no longer uses the CPU. A test's own
limit, ``COV_TIMEOUT`` (10,800 s), includes the wait for the build it
shares. We limit CPU time rather than wall time because on a loaded machine
a wall-clock limit fails tests that are merely slow.

Figures
~~~~~~~

The figures below are those of ``make coverage`` in the release CI run
(408 s of wall time and 32 CPU-minutes at six jobs, 36 tests). Lines and
branches of the shipped RTL, per unit:

============================  ====================  ====================
Unit                          Lines                 Branches
============================  ====================  ====================
kn_cluster                    2/2 (100.0%)          4/4 (100.0%)
kn_cluster_fill               7/7 (100.0%)          18/18 (100.0%)
kn_cluster_req                31/31 (100.0%)        74/74 (100.0%)
kn_count_sum                  11/11 (100.0%)        12/12 (100.0%)
kn_ctx                        231/234 (98.7%)       179/180 (99.4%)
kn_dma                        64/64 (100.0%)        84/84 (100.0%)
kn_err                        22/22 (100.0%)        18/18 (100.0%)
kn_fifo (library)             8/8 (100.0%)          32/32 (100.0%)
kn_host                       182/183 (99.5%)       76/76 (100.0%)
kn_kmer                       37/37 (100.0%)        14/14 (100.0%)
kn_loc_contig                 84/84 (100.0%)        48/48 (100.0%)
kn_loc_walk                   145/145 (100.0%)      122/122 (100.0%)
kn_mport                      31/31 (100.0%)        30/30 (100.0%)
kn_ocache                     111/111 (100.0%)      106/106 (100.0%)
kn_occ                        271/271 (100.0%)      159/160 (99.4%)
kn_ram_1r1w (library)         8/8 (100.0%)          10/10 (100.0%)
kn_ram_1rw (library)          8/8 (100.0%)          10/10 (100.0%)
kn_rdec                       109/109 (100.0%)      150/150 (100.0%)
kn_ready_lists (library)      95/95 (100.0%)        58/58 (100.0%)
kn_ret                        187/187 (100.0%)      304/306 (99.3%)
kn_rr_arb (library)           6/6 (100.0%)          6/6 (100.0%)
kn_skid (library)             11/11 (100.0%)        12/12 (100.0%)
kn_top                        13/13 (100.0%)        8/8 (100.0%)
----------------------------  --------------------  --------------------
Total                         1,674/1,678 (99.8%)   1,534/1,538 (99.7%)
============================  ====================  ====================

Verilator counts a line only inside an always or initial block, so
continuous assignments and the arms of conditional operators are not in
these figures, and the wiring units (kn_cluster, kn_top) show only their few
procedural lines. ``build/coverage/report/missed.txt`` lists what is missed.

Cover points, with their hits summed over the runs:

==============================  ========  ============
Cover point                     State             Hits
==============================  ========  ============
fifo_full_each                  known        4,266,537
seed_crosses_contig_start       hit              9,471
seed_crosses_strand_end         hit              5,764
walk_two_lf_steps               hit             36,561
sample_straddles_line           hit              1,986
sample_straddles_page           hit                 33
sample_second_half_first        hit                951
sample_port_passes_held         hit              2,552
all_ids_taken                   hit             30,381
all_mshrs_taken                 hit          7,971,303
sentinel_row                    hit              5,063
bucket_offset_0                 hit             16,802
bucket_offset_127               hit             11,008
occ_count_carry_32              hit              1,569
abort_many_epochs               hit                  7
dram_error_many_epochs          hit                 45
status_cg.code.ok               hit             36,785
status_cg.code.n_in_pattern     hit                 75
status_cg.code.length_error     hit                 18
status_cg.code.mem_error        hit                112
status_cg.code.format_error     hit                  6
status_cg.code.host_error       hit                  1
status_cg.code.aborted          hit                 77
status_cg.code.desc_fault       hit                  6
status_cg.code.write_error      hit                 10
status_cg.code.ring_fault       hit                  6
result_area_overflow            hit                 17
reset_traffic_then_access       hit                  1
reseed_abort_running            hit                  3
reseed_abort_waiting            hit                  1
reseed_dram_error_running       hit                 49
reseed_dram_error_waiting       hit                 15
reseed_reset_running            hit                  1
reseed_reset_waiting            hit                  1
occ_slot_used                   hit                183
occ_step_moved                  hit                 10
smem_cg.kind.palindrome         hit                 13
smem_cg.kind.end_at_n           hit                 40
smem_cg.kind.end_at_read_end    hit                401
smem_cg.kind.cap_exact          hit                  1
reseed_cg.kind.record           hit                136
reseed_cg.kind.store_full       hit                 63
reseed_cg.kind.locate           hit                  1
reseed_cg.kind.abort            hit                  3
dram_id_two_reads_open          hit              7,231
dram_rready_low                 hit                145
host_rready_or_bready_low       hit            729,138
host_burst_to_4k                hit                 43
==============================  ========  ============

One cover point is a listed known miss. ``fifo_full_each`` asks that every
FIFO instance of the small top level be filled. Of its 196 instances 36 are
filled by the top-level runs, 71 only in the unit benches and 42 are
asserted never full, and the other 47 can fill but no listed test fills
them. Each of those is listed with its reason in
``dv/coverage/fifo_misses.tsv`` (``build/coverage/report/fifos.txt`` gives
every instance). ``dram_rready_low`` (the engine holds DRAM RREADY low while
RVALID is high) is reached by ``test-top-locate-rready-one``.

Running time
~~~~~~~~~~~~

In the release CI run ``make coverage`` took 408 s of wall time and 32
CPU-minutes at six jobs, inside the 50 CPU-minutes that CI gives it. Most of
it is the two top-level builds and the unit bench builds.

The shared runtime library and clang were measured on the present list
with ``make coverage COV_JOBS=4``, once on the tree before them and once
after, both runs side by side on the shared machine (load average between
18 and 44). GNU time gave 2,909 CPU-seconds (48 CPU-minutes) before and
2,423 (40 CPU-minutes) after, and the two reports were the same to the last
hit count. The build logs split the cost as follows (the remainder is the
runs, the report and, after the change, the one compile of the runtime
library):

==============================  =================  =================
Part (CPU-seconds)              Before             After
==============================  =================  =================
Top-level builds (2)            1,084              899
Unit bench builds (14)          686                478
Runs and the rest               1,139              1,046
Whole run                       2,909              2,423
==============================  =================  =================

Of a top-level build, Verilator takes about 55 CPU-seconds and the compiler
the rest. The compiler time fell from 502 and 472 CPU-seconds to 401 and
383, so most of a top-level build is now the testbench's initial-block file
(about 17 MB of C++ with six dispatch arms), which g++ compiles at -O0 in one
job. ``test-top-locate-rready-one`` keeps its own build, because its 64
contexts and walk slots a cluster change the RTL, and the other listed
top-level tests would cover different sizes in that build. Its run took
about 90 CPU-seconds against 8 to 9 CPU-minutes for its build, so building it
at -O0 was considered but not measured.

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

Status
------

The measured throughput figures, each with the make target that measured
it, are in the README ("Measured results"). The three targets are checked by
``make targets`` in every CI run.

The model counts no steps for a fragment shorter than the minimum length,
which the specification lets the engine search, and none for a read that
fails, while the engine counts the steps it made before the failure. The
counter tests therefore lengthen such reads, and the SMEM and locate runs
check counter 2 as at least the model's count. "Reading LO latches HI" needs
2^32 events to be seen at the top level; it is checked in the register
unit's testbench (``test-hostret-regs``), which presets a counter near a
carry.

The known failures are listed in ``dv/known_failures.txt``, and each design
failure is written up with its stimulus in the testbench's failure log
("Top-level test failures"). The
coverage figures are in the section above.
