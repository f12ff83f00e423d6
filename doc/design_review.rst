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
     - none (a measurement with ARREADY held low was not run)
     - not covered
   * - T8
     - low
     - README, failure log and known failures still described locate as not built and the old SMEM figures
     - Documents updated with this release
     - none (documents)
     - done
   * - T9
     - medium
     - With RESERVE 8 the window locate rate rises 6% but the whole-run rate falls 8%, and the ports sit near 0.6 to 0.75 reads a cycle, so the bound on the locate rate is neither DRAM nor LF issue
     - Not traced in this release. RESERVE kept at 8 by the window figure
     - test-top-perf-locate
     - open (known issue)
