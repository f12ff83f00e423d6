Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
only the requirements and the plan. Each row is a case they worked through
and showed to fail, the change made, and the test or run that covers it. The
state says whether that test exists and passes in the last ``make ci`` run
(``make model`` and the long runs of ``make test-top-long`` run outside CI).
Rows R1 to R13 come from the first review and S1 to S5 from the second.
Rows T1 to T8 come from a third review, of the changes made to reach the
SMEM target and of the locate path as built, by a reviewer who had the
requirements, the plan and the documents but not the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - R1
     - high
     - Both halves of a two-bucket step hit in different banks in one cycle; each lane stores a first half and the step never completes
     - Responses are steered to a lane by context bit 0, so both halves meet in one lane; per-lane partial buffer with write-to-read bypass
     - test-occ-512, test-occ-4 (same-cycle and back-to-back halves) with the bound assertion that every step completes exactly once; bank models kn_bank and kn_ocache_bank (make model)
     - passes
   * - R2
     - high
     - A locate read's summary is written with status OK, then the result area fills and positions are dropped with no status left to change
     - Position slots are reserved with the SMEM record, before the summary; unreserved rows are not walked and the summary carries RESULT_OVERFLOW; a failed walk writes its own record with a status
     - test-top-locate-overflow (result area runs out in the middle of the SMEMs); test-top-locate-err-sample and test-top-locate-dram-error (failed walks write MEM_ERROR records); test-hostret-ret (reservation at exactly full room, record fits but positions do not, later smaller record of the same read)
     - passes
   * - R3
     - high
     - A fill picks as victim the way a pending hit is about to read; the hit counts the wrong bucket with status OK
     - Each bank is one in-order pipeline and fills enter at the tag stage like lookups
     - kn_bank and kn_ocache_bank models (make model); test-ocache-full and test-ocache-small (fill to the set of a hit in the same and the next cycle, with a checker cover)
     - passes
   * - R4
     - high
     - Seeding from the 12-mer table at every anchor drops a true SMEM [40,60) found from anchor 50
     - The table seeds a forward pass only when the twelve bases lie in the fragment, the 12-mer occurs and x + 11 - fragment start is below the minimum length
     - test-model-smem (model against plain BWA and a brute-force enumerator on reads built for the case); test-top-smem-r4
     - passes
   * - R5
     - medium
     - s = 1000 and cap = 500 resolve rows k..k+499 where BWA-MEM resolves k, k+2, ..., k+998
     - Rows k + j*floor(s/cap) when s exceeds the cap, quotient by shift-subtract once per SMEM
     - test-top-locate-cap (s = cap-1, cap, cap+1, 2cap+1); test-top-locate-caps (caps 1 and 1,023); test-walk-basic (caps 1 to 1,023 around s)
     - passes
   * - R6
     - high
     - A two-beat sample read at bytes 4095..4099 of a page is a burst crossing 4 KB
     - A straddling sample is two single-beat reads joined in the walk slot; every DRAM read is one beat
     - DRAM protocol checker of the top-level testbench (single beats, no 4 KB crossing) in every top test; test-top-locate-sample-edge and -sample-edge-high (samples across a line, ending a page and across a page); test-walk-samples
     - passes
   * - R7
     - high
     - A length of 400 after 3,000 reads were dispatched overwrites the next context's read, truncates or hangs the epoch
     - Each length is checked on arrival; outside 1..320 the read ends with LENGTH_ERROR without a context
     - test-top-lengths, test-top-length-error, test-dmardec-directed
     - passes
   * - R8
     - high
     - Index registers rewritten while reads are in flight, or a new genome loaded over cached lines
     - Index and contig writes only while ENGINE_IDLE, else SLVERR; an index write clears every cache valid bit
     - test-hostret-regs; test-top-index-regs (write while busy and idle, reload a second index and rerun)
     - passes
   * - R9
     - medium
     - Reset in mid-traffic while the far ends are not reset: a stale R beat reaches the new owner of an ARID
     - rst_n is the ARESETn of all five interfaces, so the far ends reset too; an orderly stop waits for ENGINE_IDLE. No timed quiet window, because no response age can be bounded
     - test-top-reset, test-top-reset-strict (slave models reset with the engine, every VALID and READY low in reset, a register access in the first cycle after reset)
     - passes
   * - R10
     - high
     - A repeat seed starts 128 walks on one line; with eight targets per MSHR most go as direct reads to one port
     - Targets chained by a next pointer per requester slot, so a merge never fails while the line is in flight
     - test-ocache-full (merge storm of 128 requests on one line); test-top-perf-locate (make test-top-long)
     - merge storm passes; locate rate below target (known issue)
   * - R11
     - high
     - Fill presence checks take tag read bandwidth and the SMEM port rate falls to about 0.67
     - Only MSHR reads fill; direct reads never fill, so there is no presence check; tags in 1R1W files, valid bits in flops
     - kn_ocache_bank_chk (a set never holds one tag twice) in every cache and top test; test-top-perf-smem
     - assertion passes; SMEM port rate below target (known issue)
   * - R12
     - high
     - One-port context RAMs allow 0.5 events per cycle against 0.73 steps per cycle per cluster needed
     - Step results in their own 1R1W array, state in 1R1W, list in two banks by context parity
     - kn_ctx_chk (a list bank never sees a read and a write in one cycle); test-top-perf-count, test-top-perf-smem
     - steps per cycle above target on count; SMEM port rate below target (known issue)
   * - R13
     - medium
     - 32 epochs with 16-read batches keep only 512 reads in flight
     - 128 epochs
     - test-top-batch-sizes (batches of 1, 16 and 256); no performance run with 16-read batches
     - functional test passes; performance not measured
   * - S1
     - high
     - Ring 0's host stops reading completions; ring 0 takes all 128 epochs and ring 1 never starts
     - A ring takes an epoch only while its open epochs plus unread completions fit its completion ring
     - test-hostret-ret (credit phase); test-top-cpl-credit
     - passes
   * - S2
     - high
     - With one read per ARID, 1,024 reads in flight give 0.106 positions per cycle, below 0.12, and the SMEM search before locate was not budgeted
     - Two reads in flight per ARID with a two-deep destination queue per ID, 512 per port; the locate budget counts the search reads
     - test-mport-random, test-mport-exhaust, test-mport-reorder (two per ID, in order per ID); test-top-perf-locate (make test-top-long)
     - port tests pass; locate rate below target (known issue)
   * - S3
     - high
     - A read with an N has no representation: the read RAM holds two bits a base, and fragments given their own contexts would share one summary
     - One context per read; the read store keeps an N mask beside the bases and the context finds the fragments
     - test-top-smem, test-top-smem-full (reads with single Ns and runs of N); test-ctx-smem
     - passes
   * - S4
     - high
     - A failed completion-record write is followed by an index update, so the host takes the previous lap's record as new
     - On a completion write error the index does not advance; the ring faults, raises its interrupt and drains its epochs without completion records; one completion record in flight per ring
     - test-hostret-ret (completion write error and record in flight phases); test-top-cpl-write-error
     - passes
   * - S5
     - medium
     - A 25-contig table loaded over a 16,384-contig one is searched through the old upper entries
     - A contig count register; entries at or above the count compare greater than any position
     - test-top-locate-contig-reload (a full table of 16,384 contigs, then a short one over it, then one contig); test-contig-random and test-contig-small (reload with fewer contigs)
     - passes
   * - T1
     - high
     - The locate budget took the in-flight limit (6.8 reads a cycle) for the issue limit; the four ports issue at most 4, so with no shared read the engine locates at most 0.114 positions a cycle, and 0.086 at 0.75 reads per port
     - Budget restated at four reads a cycle; at least 29% of locate reads must be hits or MSHR merges; the locate run prints counters 3 to 6
     - test-top-perf-locate (make test-top-long)
     - budget corrected; locate rate below target (known issue)
   * - T2
     - high
     - kn_occ takes one request a cycle, a step or an LF step, so a cluster cannot reach the 0.93 LF steps a cycle the target needs beside its search steps
     - kn_occ takes a step and an LF request in one cycle, each with its own queue, and issues one lookup to each bank. The walk engine still issues one LF step a cycle per cluster
     - test-occ-512 and test-occ-4 (both kinds taken in one cycle, both banks at once); test-top-perf-locate
     - occ tests pass; locate rate below target (known issue)
   * - T3
     - high
     - One cluster whose walk engine is full stalls the shared placement pipeline through its locate work stream, and every cluster and ring stops placing results
     - Already so as built: a record is selected only while its cluster has locate room, counting its records in the later stages; it waits in its own input slot
     - test-hostret-ret (one cluster's locate work held off for 10,000 cycles while the others place one item a cycle)
     - passes
   * - T4
     - high
     - A record and its context's summary pass the pipeline in consecutive cycles after a stall; the summary reads the table before the record's write. Two summaries of one context back to back show the first read's counts
     - Already so as built: the reservation stage takes the entry of the item ahead and of the last table write, for summaries as for records
     - test-hostret-ret (held pairs: a record that fits, a failed record, two summaries of one context)
     - passes
   * - T5
     - medium
     - The last position fills its epoch while its host write still waits, so the completion could pass the data; a record and a position of one epoch in one cycle could lose a count
     - Already so as built: a write counts as outstanding in the cycle its slot fills, and both counts of one cycle are taken
     - test-hostret-ret (held host writes; record and position in one cycle; completion never written ahead of an unanswered data write)
     - passes
   * - T6
     - medium
     - "Fewer than RESERVE free" keeps only RESERVE - 1 MSHRs for walks, and the reserve contradicts counter 6 and the bank checker
     - A search miss allocates only while more than RESERVE are free; counter 6, the contract and the checker reworded
     - test-ocache-mid and test-ocache-full (reserve case); kn_ocache_bank model with walk slots (make model)
     - passes
   * - T7
     - low
     - The per-port queues move head-of-line blocking rather than remove it: port 0's AR held 10% of cycles drops every port from 0.749 to 0.681 in a queue model
     - None: the requirement's DRAM model has no AR backpressure, where the queues sustain 0.75 and saturate at 0.92
     - test-top-perf-smem-ar10 and test-top-perf-locate-ar10 (port 0's ARREADY low on a random 10% of cycles; measurements, listed in the verification document)
     - measured
   * - T8
     - low
     - README, failure log and known failures still described locate as not built and the old SMEM figures
     - Documents updated with this release
     - none (documents)
     - done
   * - T9
     - medium
     - With RESERVE 8 the window locate rate rises 6% but the whole-run rate falls 8%, and the ports sit near 0.6 to 0.75 reads a cycle, so the bound on the locate rate is neither DRAM nor LF issue
     - Traced with the locate probe: every walk slot is busy, kn_occ admitted LF steps about 0.7 a cycle, and the ports' R channels were stalled about 31% of cycles behind the cluster's single fill input, so a DRAM read took about 520 cycles. Fixed by the locate-path change (rows L1 to L10)
     - make probe-locate, test-top-perf-locate
     - passes

Review of the locate-path change
--------------------------------

After the first build missed the locate target, the plan was changed and
reviewed again by one reviewer (rows L1 to L5). The change as built departs
from the plan in places, so a reviewer who wrote none of it worked cases
through the merged design with the requirements, the plan, the documents and
the RTL (rows L6 to L10), and the rows L1 to L5 were checked against the
build. The state is that of the last runs before this release.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - L1
     - high
     - With per-port request queues in the cluster, 31 direct walk reads of one line fill one port's queue; the next miss cannot leave its bank, so its hits, its misses for other ports and its fills wait, and at 8 IDs a port the engine hangs
     - A lookup enters a bank only with a place reserved in its line's port queue, taken by kn_occ at the pick (rows P1 to P3 below) and released on a hit or merge, so a bank never stalls on a request queue
     - test-top-locate-one-port (8 IDs a port, 2 MSHRs, repeat seeds leaning on one port, returns in bursts); test-ocache-small, -mid and -full (one port queue held full); test-creq-full and test-creq-hold; the request path's place properties (make formal, creq-places)
     - passes
   * - L2
     - high
     - 110,295 of 136,702 reads were direct and chaining barely acted; 64 MSHRs of 300 cycles carry at most 0.21 reads a cycle, so widening alone adds no sharing
     - Both walk-miss policies were built and measured on the locate mix: direct reads 0.0919 and 0.0964 positions a cycle (one and two read streams), waiting for an MSHR 0.0903 and 0.0926; direct reads kept. Most direct reads turned out to be search misses, not walk misses
     - test-top-perf-locate with +ocache_stats (both policies, the cache document gives the figures); measured again with test-top-target-locate and +ocache_stats on the build whose fills share their tag-stage slot: direct reads 0.1365 positions a cycle and 23.7 DRAM reads a position, waiting for an MSHR (holding the walk slot and no place) 0.1299 and 21.4
     - measured again; direct reads kept
   * - L3
     - medium
     - Walks woken by one fill offer LF(r) and LF(r+1) on both lanes in one cycle; one waits, and with no MSHR free both read the line
     - kn_occ joins two LF steps of one cycle in one bucket into one lookup; the partner's answer crosses to its own lane through a 16-place queue
     - test-occ-512, test-occ-4 (paired LF steps), test-occ-lf-rate; test-top-locate-meet and -meet-full (seeds with s of 128 or more)
     - passes
   * - L4
     - medium
     - Balancing on most free walk slots sees stale counts and sends every SMEM to the tie-break cluster while all slots are busy
     - kn_ret counts outstanding walks per cluster itself (min(s, cap) added at the handoff, one off per finished walk) and picks the fewest, ties round-robin
     - test-hostret-ret-cl4 and the balancing phases of test-hostret-ret; test-top-locate-walks-full (later work posted while the first burst holds the walks)
     - passes
   * - L5
     - low
     - The plan said one read per ARID, at most 0.853 reads a cycle at 300 cycles, below what the locate target needs
     - Plan text brought in line with the build: 256 IDs of two reads each, 512 in flight a port
     - test-mport-rate
     - passes
   * - L6
     - medium
     - kn_occ keeps one in-order buffer per bank and the bank refuses its head while that head's port has no room; a lookup for another port of the same bank waited about 200 cycles behind it
     - kn_occ works out each head's port a stage early and takes the lookup's place at the pick, with one admission decision per port per cycle, so a picked lookup never loses its room and the parking place is gone (rows P1 to P3 below)
     - test-occ-* room phases (other port taken 7 cycles after its request); test-occ-same-port (lookups for one port picked back to back); test-occ-last-places and test-occ-ports-random
     - passes
   * - L7
     - high
     - Every port's R channel had data waiting in every cycle but was stalled 31 to 33% of cycles, because each cluster took one line return a cycle into its cache and its two-entry direct-read buffer filled; a read took about 520 cycles and a walk step about 700
     - Two line-return inputs into the cache, one per bank (MSHR returns by bank, direct returns by lane), a four-entry direct buffer per lane, and two registered picks in kn_cluster_fill
     - test-ocache-fill-rate (1.95 returns a cycle); test-top-locate-rready; test-top-perf-locate and make probe-locate
     - passes
   * - L8
     - medium
     - The locate budget assumed about 3 search reads a position and 320 cycles a step; the mix has 7.08 search steps a position and the window paid 1.26 reads a step, and 2,048 busy slots over 32 steps allow at most 533 cycles a step
     - Budget restated in step time and return acceptance in the architecture document
     - make probe-locate (cycles per LF step)
     - done
   * - L9
     - low
     - make probe-locate no longer built after the walk engine and kn_occ were changed
     - Probe references brought to the two LF lanes and the two fill inputs
     - make probe-locate
     - passes
   * - L10
     - low
     - The documents described neither kn_cluster_req nor kn_cluster_fill, and still gave the old queues, balancing rule and locate figures
     - Documents brought in line with this release
     - none (documents)
     - done

Review of the result writer's settled bits
------------------------------------------

The result writer once found drained epochs by testing every epoch in every
cycle: the reads plus the reserved slots equal the responses plus the
dropped positions, with nothing in flight. It now keeps the response count in
a RAM and sets an epoch's settled bit from the update that brings the count
level with the epoch's room row. A reviewer who wrote none of it worked cases
through the RTL cycle by cycle. Cases that the RTL handles but that no test
reached are listed with the signals that handle them. The state is that of
the unit bench after the fixes.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - E1
     - low
     - A write answered in the cycle after its handshake. The RTL handles it, because a summary or record that leaves stage C in cycle t is written at t+2 at the earliest and counted from t+4, and the last row write of its batch came before t. No test answered a write sooner than three cycles after it
     - No RTL change. The bench can answer every write in the next cycle, and it fails a completion record written in the cycle its last data response arrives
     - test-hostret-ret, phase "write responses in the cycle after the write"
     - passes
   * - E2
     - low
     - A reservation in stage C and the last summary's response in one cycle. For one epoch this cannot happen, because every record of a read passes stage C before the read's summary does. A count read beside a row write of its own epoch gets the old row, and the sum it sees is still at least one. Neither case was asserted or reached on purpose
     - The checker asserts that no update settles its epoch from a row read in the cycle stage C wrote that row
     - test-hostret-ret, phase "reservations beside the last summary's response" (count reads beside their own row write, and an epoch settling beside another epoch's row write); the assertion in every test
     - passes
   * - E3
     - low
     - Setup of an epoch number while an update of its previous batch is in flight. A count update in stage 2 would set the counted bit after the setup cleared it, and the new batch would start from the old count. The RTL never gets there, because the fastest reuse (a ring whose completion write failed frees a settled epoch without a record) sets the epoch up six cycles after its last update, and an update takes three. Nothing asserted it
     - The checker asserts that a setup finds no update and no queued dropped position of its epoch
     - test-hostret-ret, phase "an epoch set up again right after its release" (six cycles measured); the assertion in every test
     - passes
   * - E4
     - medium
     - A dropped position is counted only in a cycle without a data response of another epoch. While ring 0's 1,500 summaries were answered one a cycle, a dropped position of an aborted ring waited 1,485 cycles, and the full drop queue closed the position port for every ring for that long
     - A dropped position that has waited 15 cycles stops the write port until it is counted. The longest wait measured is now 18 cycles
     - test-hostret-ret, phase "drop queue full behind responses of another epoch" (fails on the RTL before the fix)
     - passes
   * - E5
     - low
     - The drop queue full. The position port counts the queue, the three position stages and the position taken, so the queue never takes a ninth entry. No test filled it
     - No RTL change
     - test-hostret-ret, phase "drop queue full behind responses of another epoch" (queue full for 53 cycles)
     - passes
   * - E6
     - low
     - Abort and MEM_ERROR with every epoch open. The RTL handles it. Allocation stops, records of the aborted ring are not reserved, its positions are dropped and counted, summaries are written and counted as usual, and MEM_ERROR reads and positions are written like OK ones. The abort tests kept at most a little over half of the epochs open
     - No RTL change
     - test-hostret-ret (8 epochs) and test-hostret-ret-full (128 epochs), phase "abort and MEM_ERROR with every epoch open"
     - passes
   * - E7
     - low
     - Reset with count updates in stages 1 and 2 and dropped positions queued, then every epoch number used again. The RTL handles it. Reset clears the update valids, the drop queue and the counted and settled bits, and a setup clears the counted bit and rewrites the room row before the batch's first item. The reset test had no update or drop in flight
     - No RTL change
     - test-hostret-ret, phase "reset with count updates and dropped positions in flight"
     - passes
   * - E8
     - low
     - The settled bits were compared only with a shadow fed by the design's own slot counts, so a wrong count of reserved slots would agree with itself
     - The bench counts each epoch's reads, the slots of the records it places in its own reference, and the responses and dropped positions at its own handshakes, and fails any epoch that shows settled with work left. Settling one update early on a copy of the RTL was caught
     - every test-hostret-ret* run
     - passes

Review of the pick-time reservation
-----------------------------------

The occurrence unit now takes each lookup's place in its port queue at the
pick (rows P1 to P3 of the plan's review). A reviewer who wrote none of the
change worked cases through the RTL as built: the rows below, a hit or merge
releasing a place in the cycle of a pick, an abort or SLVERR with places
reserved, a reset in mid-traffic and one port that takes no read for 5,000
cycles. Rows P4 and P5 deal with the unit port budgets.

Most of the cases hold. A release and a pick meet in one edge of the request
path's count (``used_next`` adds ``rsv_count`` and takes off both
``rel_valid`` and the pop), and a release never comes before its pick is
counted, because the lookup needs at least four cycles to reach the bank's
data stage. The path has no abort: a picked lookup always ends in its bank
as a read or a release, and an SLVERR comes back after the read has left the
queue, so neither can leave a place behind. Reset clears ``rsv_count_reg``,
the count, the bank pipelines and the port queues on the same edge, and
every port shows full room on the second cycle after it.

The faults found are waits, and nothing is lost in any of them. A pick is
made only when every place it needs is free in that cycle, and lookups that
need one place take each place as soon as it frees, so a requester that
needs more than one, or one whose bank always decides second, can be passed
over for as long as the other traffic lasts (P6, P7). The waiting step then
holds up every search step behind it. These two are fixed. A port that takes
no reads at all holds up more than its own reads (P8, P9). Those two are
known weaknesses and are left open, because the traffic resumes without loss
once the port takes reads, and their fixes lie outside the pick.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - P1
     - high
     - A walk miss that waits for an MSHR holds its place with no read; after as many such misses as the port queue has places, the port stays full and the engine hangs
     - Walk misses with no MSHR free are read directly; every lookup reaching the bank's data stage either pushes a read or raises ``rel_valid`` one cycle later, and nothing else holds a place
     - test-ocache-small, -small-top, -mid and -full (every MSHR taken and one port queue held full, exhaustion); test-rsv-creq-edges (two releases in the edge of a pick); the place assertions of the request path and kn_occ checkers
     - passes
   * - P2
     - high
     - A two-bucket step reserves its first half on port 1 while an LF lookup takes port 3's last place; the second half finds no room and every later step waits
     - A step is picked whole, both halves reserving in one cycle (two places on one port); a step whose ports lack room waits at the head of the step queue
     - test-occ-last-places (two-bucket steps across two ports with one place left each, both LF lanes going for them); test-occ-ports-random; test-rsv-two-places and test-rsv-two-ports (P6)
     - passes
   * - P3
     - high
     - Both banks pick for port 2 with one place left, or a 12-mer read takes the last place in the cycle of a pick; the queue overflows, or lookups starve a sample read
     - The banks decide in turn in one cycle against one room; picks stop one place short of the depth, and a side read enters only the place that the count with the reported picks leaves
     - test-creq-last-place (both banks and both side sources on one port, bound on a side read's wait); test-occ-last-places (both banks at one place); test-creq-full and test-creq-hold; test-rsv-creq-edges (a 12-mer read taking the last place in the cycle of picks for the two before it)
     - passes
   * - P4
     - high
     - A unit's outputs were held only 20 ps past the edge while the receiving unit assumed 40 ps on its inputs, against an ideal clock, so two units that passed their layouts alone could miss hold at their boundary by about 60 ps plus skew, and units with wide registered inputs needed thousands of hold buffers against a clock tree 120 to 450 ps deep
     - Outputs hold until 40 ps after the edge and inputs count on at most 15 ps (40 less a 25 ps skew allowance). Ports are timed from the clock's arrival at one register of the unit (the first flip-flop by name) at each corner, and that arrival, which the top-level tree is built to, must stay within 25 ps of the unit's figure in the flow's unit list
     - make pnr over every unit of the layout list in one call, with scripts/check_pnr.sh reading the reference register's clock arrival at both corners and the constraint values; kn_ret_place now meets hold
     - passes (every unit on the release RTL, in one call)
   * - P5
     - high
     - Inputs and outputs each left the other side 30% of the period, so each side could spend 70%, and a 1.3 ns output path into a 1.3 ns input path passed both layouts and missed the clock by about 0.5 ns
     - 40% of the period after the last register, 10% for the wire and 50% before the first register add up to the period. Every path from an input to an output has its own limit with its reason, listed in the layout document. Synthesis of a unit uses the same budgets
     - make pnr per unit and make synth UNIT=<unit> with the same budgets; make synth of the whole design times every path between units
     - passes per unit, and make synth of the whole design meets its gate with these budgets
   * - P6
     - high
     - A two-bucket step whose halves need two places on one port, or one place on each of two ports, waits at the head of the step queue while LF lookups take every single place those ports free. With the port freeing a place every second cycle the step was not picked in 20,000 cycles, and every search step behind it waited too
     - Age limit on the head step. After 16 cycles without a pick (``step_age_reg``), LF heads whose line folds to one of the step's ports are not offered to either bank (``step_hold_reg``) until the step is picked. The hold is a register and clears at the step's first pick, so a step whose places are already reserved is never held. The step is now picked 24 cycles (one port) and 23 cycles (two ports) after it reaches the head
     - test-rsv-two-places, test-rsv-two-ports; since the port-independence change the age limit is replaced by the aged slot (H3, H4), and the checker asserts the pick bounds of every head instead
     - fixed, passes (superseded by the aged slot)
   * - P7
     - high
     - The first bank alternates every cycle, so a port that frees a place every fourth cycle (four clusters taking turns on it) always frees it in a cycle where the same bank decides first. A one-bucket step of the other bank waited over 20,000 cycles behind that bank's LF lookups for the port; in the other phase it waited 9 cycles
     - A bank that wanted a lookup and was refused while the other bank picked decides first from the next cycle until it picks (``keep_first_reg``), and the age limit of P6 backs this up for steps. The step is now picked after 13 and 8 cycles in the two phases. The LF variant, LF lookups of both banks on a port that frees a place every fourth cycle, gave one bank no lookup in 4,000 cycles before the change and gives each bank 500 now
     - test-rsv-one-place, test-rsv-lf-share; since the port-independence change each bank picks on its own against registered open bits (H1), so there are no turns to lose
     - fixed, passes (superseded by independent bank picks)
   * - P8
     - medium
     - A port that takes no read holds up the lookups of other ports and the other bank. An LF lane's eight credits are shared by its two bank queues, so the queue held by the port soon takes all of them, and the lane stops. No LF lookup of the other bank for a free port was picked in 4,900 cycles. The step queue also stops once a step for that port reaches its head, as the plan allows. This contradicts the README and the architecture document, which say a busy port never holds up reads for the others
     - Fixed by the port-independence change. LF steps wait in one ready store per lane with a list per bank and port, and the lane's ready is a register that takes no credit, so a held port stops only the lookups that need it
     - test-rsv-held-port (4,900 bank 1 lookups for a free port in the last 4,900 cycles of the hold), test-rsv-held-split, test-top-port-hold-smem and -smem-full
     - fixed, passes
   * - P9
     - medium
     - A 12-mer or sample read for a port that takes no read waits in its source's register slice, and every later read of that source waits behind it. A 12-mer read for port 0 and a sample read for port 1 left about 5,010 cycles after port 2 stopped taking reads
     - Fixed by the port-independence change. The 12-mer unit and the sample unit keep their reads in per-port ready stores and drive one stream per port, the 12-mer unit splits its credits by port, and the request path ends each stream in a hold register of its own, served round robin by port
     - test-rsv-side-held (both reads for free ports leave 31 cycles into the hold, bound 50), test-kmer-held-port, test-walk-held-port, test-top-port-hold-locate
     - fixed, passes

Review of port independence
---------------------------

The held-port tests showed that one DRAM port whose ARREADY stays low stops
every lookup of a cluster within a few hundred cycles (P8, P9, and the search
step waiting at the head of its queue). The plan was changed so that every
requester's step, LF step or side read waits in storage with a place for each
requester and is picked per port, with no credit, queue or slice shared in
order between ports. One reviewer worked cases through that change and the
reservation rules beside it, and found the four faults below in the plan as
first written. Each was fixed in the plan before the RTL was built.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - H1
     - high
     - With four port heads per picker, a step taking port 2's last place makes LF lane 0 fall back to its port 3 head, which decides port 3's last place against lane 1, and only then may a 12-mer read be admitted against that cycle's picks: three chained selects on a path that met 480 MHz by a few picoseconds, then a unit boundary
     - A port is open to picks from a register (``port_open``) while its count leaves room for two cycles of picks at ``KN_PICK_PLACES`` (6) each; port queues deepened to 20; each bank picks on its own; one side read per port per cycle, only while the count with the last cycle's picks leaves a place
     - make synth UNIT=kn_occ (+6.5 ps by the layout estimate, worst path from an LF pick into the ready store) and UNIT=kn_cluster_req (+6.8 ps); test-rsv-port-limit (both banks and the aged slot on one port at its limit, 241 cycles with all three taking places, no overflow); test-creq-headroom (six places a cycle and both side sources on one port, count reaches 20, no overflow); creq_open_headroom, creq_queue_no_overflow and the creq-places proof
     - fixed, passes
   * - H2
     - high
     - Walks at rows r and r+1 on the two lanes step into one bucket on port 3 in one cycle; admission counts two places, the pair makes one lookup and one release, so port 3's count creeps up by one per pair until it stays closed with nothing queued, and the cluster hangs
     - Pairs are formed before the issue store; a pair is one entry of the carrier's store, one place and one release or consumption
     - test-rsv-lf-pairs (2,998 pairs at a read a cycle and 156 with the port at its limit; places equal lookups and the count returns to zero); occ_pick_sent_once and occ_pick_no_leak in every test; the occ-lookup proof (each place used by exactly one lookup)
     - fixed, passes
   * - H3
     - high
     - Aged step S (ports 1 and 2) holds the one-place picks of both ports, then moves to the tail of port 2's list behind one-bucket steps T1 to Tk; when port 2 is released, T1 is held by S, so S never reaches the head and both ports stay closed for good, also with two full ports and no held one
     - An aged step leaves the port lists for the cluster's one aged slot, which never moves and is served ahead of the picks
     - test-rsv-split-aging (400 split steps on two full ports, 293 through the slot; with port 3 full and held a split step reached the slot after 46 cycles, and after the release every step finished within 67 cycles); test-top-port-hold-release and -release-full (two holds in turn, every result checked after them)
     - fixed, passes
   * - H4
     - high
     - Port 0 held for 5,000 cycles: about 20 contexts wait with a step split between port 0 and port j; each, after AGE cycles, holds every one-place pick of port j, so within about a thousand cycles every free port is held too
     - The aged slot holds no other work: it takes the places its step needs as each port has room, ahead of other picks, and is the one exception to the rule that only a pick holds a reservation
     - test-rsv-held-split (port 0 held 5,000 cycles with 20 split steps waiting, LF lookups for ports 1 to 3 at 2.000 a cycle, as before the hold); test-top-port-hold-smem and -smem-full with their criteria unchanged; the pick-bound assertions of the occurrence unit's checker in every test that binds it
     - fixed, passes

Review of re-seeding
--------------------

Re-seeding, BWA-MEM's second seeding round, was added to the context unit
after release 1.0. One reviewer worked reads through the changed plan and
recomputed its budget, and found the three faults below. Each was fixed in
the plan before the RTL was written. The rows are named RS1 to RS3, because
S1 to S5 above belong to the second review of the first plan.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - RS1
     - high
     - A 150-base read occurs once, and its bases 60 to 89 occur twice more. The first round writes [0,150) with size 1, which qualifies, and its re-seed from 75 with m = 2 finds [60,90) with size 3, which BWA-MEM reports. A containment test that keeps the read's last output drops [60,90) as contained in [0,150), so the records are those of re-seeding off and nothing flags it. A model written from the same text agrees with the RTL
     - The containment test looks only at the outputs of its own search, and is cleared at the start of every first-round anchor and every re-seed search
     - test-top-reseed-s1 (the read above, and two reads where a first-round SMEM is written after a re-seed output that starts at or left of it, which a read-wide test would drop); the comparison of every read's records, as a multiset, with the plain two-round implementation in the re-seeding runs; test-top-reseed-keep-last, which plants the read-wide containment test in a copy of the design and the model and fails unless that comparison catches it on the S1 read
     - fixed, passes
   * - RS2
     - medium
     - Minimum length 19 and re-seed length 10: a first-round SMEM of 15 bases and size 1 is not reported, so BWA-MEM does not re-seed it, but a rule on length and size alone would
     - A qualifying SMEM is a reported one (at least the minimum length) that also meets the re-seed length and width
     - test-top-reseed-s2 (reads that hold such an SMEM, compared with the model and the plain implementation, and counter 2 compared with the model's extension steps, so an extra re-seed search fails the test even when it finds nothing)
     - fixed, passes
   * - RS3
     - medium
     - A re-seed search from the one-base interval spends its first dozen forward steps and most backward steps on intervals wider than a bucket, each of which reads two buckets: about 240 reads for 152 steps on a 150-base read, 1.3 reads a step, where the plan kept the read figures of the first round
     - The budget is restated: about 290 steps and 380 bucket reads for such a read with re-seeding, so 0.75 reads a cycle a port needs about 2.3 steps a cycle; the context state grows by about 150 bits
     - test-top-target-smem-reseed (the SMEM targets with re-seeding at length 28 and width 10, with reads a step and steps a cycle)
     - fixed in the plan; the run passes with 0.993 to 1.000 bucket reads a cycle a port and 3.659 steps a cycle at 1.089 bucket reads a step on the 4 Mb genome

Review of the shared slow port
------------------------------

A slow port is now shared between lookups and 12-mer or sample reads (the
architecture document, "Request path (kn_cluster_req)"). One reviewer who
had no part in the change worked cases through the plan: both kinds on one
port, a full queue, a held port released, the aged slot, both banks and both
side sources, credit at its limit and reset in mid-operation. The per-cluster bounds, the
headroom and the no-overflow rule held. The one fault found is below.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - SP1
     - medium
     - Port 1 is held while all four clusters fill their queues for it, picks and side reads wait and every cluster's credit reaches 12. When the port takes a read every cycle, it serves the clusters in turn, so cluster 3 opens to picks after its 25th own read, which is about the 100th read of the DRAM port, and a side read enters about 57 port reads later, against the 27 and 30 "reads it takes" that the specification stated for the port
     - The specification counts both bounds in the reads that the DRAM port takes from one cluster's queue, which is what the request path's checker counts, and says that at the port itself they can be four times as long; the architecture document's wait on a port that takes a read in three cycles is corrected from about 90 to about 300 cycles
     - The request path's checker asserts both bounds in every test (creq_pick_wait_reads and creq_side_wait_reads); no top-level run counts them at the DRAM port with four clusters waiting
     - fixed in the specification

Review of the re-seeding RTL
----------------------------

After release 1.1 a reviewer who had no part in the design read the
re-seeding RTL and the slow-port sharing against the requirements, the
interface specification and BWA-MEM's ``bwt_smem1a`` and
``mem_collect_intv``, and tried each suspicion with a probe run of the
context testbench or the C model. The descriptor checks, the pending store's
lifetime, the containment reset, the re-seed order, the qualifying rule, the
12-mer start with m, the step bound and the credit rule held. The rows below
are what was found.

.. list-table::
   :header-rows: 1
   :widths: 5 6 25 25 27 12

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covering test or run
     - State
   * - RV1
     - high
     - A text of 3,000 A/T bases with one C, and SMEM reads centred on the C at minimum length 19 and re-seed 28/10. Each read's first-round SMEM has size 1 and qualifies, and its re-seed from the C starts with a one-base interval of size 1, below m = 2. The forward pass stopped at its first step although the size had not changed, so the backward pass started on an empty list and stepped on the list entries left from an earlier read (28 of 40 reads ended MEM_ERROR in the probe, and none of the 23 expected RESEED records was written). BWA-MEM and the specification go on while the size holds
     - The forward pass ends only at a size change that finds the list full or the new size below m. The context checker asserts that no backward pass starts on an empty list
     - test-ctx-reseed-rare (the case above) and test-ctx-reseed-absent (a reference that lacks a base, so its interval has size 0); both fail on the old line, 72 and 88 errors
     - fixed, passes
   * - RV2
     - low
     - The specification said that a start interval below m needs a source SMEM of one base on a genome of a few megabases. There it cannot happen at all, because every base occurs far more often than the widest width; it needs a middle base that occurs exactly s times
     - The sentence of the interface specification ("Re-seeding") is restated, and the case of a base that the reference lacks is added
     - Document only
     - fixed
   * - RV3
     - medium
     - No test reached a minimum size of 65,536 or an SMEM size with bit 15 set (the largest sizes were near 20,000 on the top-level genome), so the top bit of the 17-bit compare and the upper half of the stored size were checked by reading only
     - A context test on a text of 65,564 A and 32,797 C
     - test-ctx-reseed-wide (first-round sizes of 32,768, 65,535 and 65,536 and RESEED records of 32,769 and 65,536; four broken copies of the prep stage each fail it)
     - passes
   * - RV4
     - low
     - No test re-seeded at a re-seed length of 320: the 320/1 batches of test-top-reseed-desc gave no RESEED record
     - A context test of exact 320-base reads at 320/1
     - test-ctx-reseed-320 (40 reads re-seeded, 33 RESEED records)
     - passes
   * - RV5
     - medium
     - The specification bounds the slow-port waits in reads that the DRAM port takes from the cluster's queue (27 for lookups, 30 for a side read), but the request path's checker counted reads leaving the queue for its two-entry output buffer, so a wait that the checker passed could be two reads longer at the port
     - The checker counts the reads that the port takes (the handshake at the request path's output) for both bounds and prints the longest waits in that count. The formal proof of the lookups' bound still counts reads leaving the queue, so at the port it proves at most 29
     - Every test-creq-* and test-rsv-* test and every top-level test (the longest waits were 25 and 16 reads, in test-creq-headroom); test-top-slow-port-ready, a top-level run whose slow port is limited by its ARREADY, which the sharing before the change fails with lookups waiting up to 50 reads
     - fixed, passes
