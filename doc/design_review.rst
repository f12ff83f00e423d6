Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
only the requirements and the plan. Each row is a case they worked through
and showed to fail, the change made, and the test or run that covers it. The
state column says whether that test exists and passes today (see the known
issues in the README for the ones that do not).

========== ======== ================================================= ================================================= ====================================== =========
Case       Severity Failing case                                      Fix                                               Covering test or run                   State
========== ======== ================================================= ================================================= ====================================== =========
R1         high     Both halves of a two-bucket step hit in different Responses are steered to a lane by context bit 0, occ unit test with same-cycle and      see below
                    banks in one cycle; each lane stores a first half so both halves meet in one lane; per-lane       back-to-back halves; assertion that
                    and the step never completes                      partial buffer with write-to-read bypass          every step completes once; bank model
R2         high     A locate read's summary is written with status OK Position slots are reserved with the SMEM record, top-level locate test with an overflowing not built
                    and the result area then fills, dropping          before the summary; unreserved rows are not       result area and with SLVERR on a
                    positions with no status left to change           walked and the summary carries RESULT_OVERFLOW;   sample line
                                                                      a failed walk writes its own record with a status
R3         high     A fill picks as victim the way a pending hit is   Each bank is one in-order pipeline and fills      bank model; cache unit test with a     see below
                    about to read; the hit counts the wrong bucket    enter at the tag stage like lookups               fill to the set of a hit in the same
                    with status OK                                                                                      and the next cycle
R4         high     Seeding from the 12-mer table at every anchor     The table seeds a forward pass only when the      model check against a naive SMEM       see below
                    drops a true SMEM [40,60) found from anchor 50    twelve bases lie in the fragment, the 12-mer      enumerator on reads built for the
                                                                      occurs and x + 11 - fragment start is below the   case; top-level SMEM test
                                                                      minimum length
R5         medium   s = 1000 and cap = 500 resolve rows k..k+499      Rows k + j*floor(s/cap) when s exceeds the cap,   top-level locate tests at s = cap-1,   not built
                    where BWA-MEM resolves k, k+2, ..., k+998         quotient by shift-subtract once per SMEM          cap, cap+1 and 2cap+1
R6         high     A two-beat sample read at bytes 4095..4099 of a   A straddling sample is two single-beat reads      walk engine test with a straddling     not built
                    page is a burst crossing 4 KB                     joined in the walk slot; every DRAM read is one   entry at a page end; AXI checker
                                                                      beat                                              (no burst crosses 4 KB)
R7         high     A length of 400 after 3,000 reads were dispatched Each length is checked on arrival; outside 1..320 top-level test with lengths 0, 1, 12,  see below
                    overwrites the next context's read, truncates or  the read ends with LENGTH_ERROR without a context 320, 321 and 400 in one batch
                    hangs the epoch
R8         high     Index registers rewritten while reads are in      Index and contig writes only while ENGINE_IDLE,   register unit test (write while busy   see below
                    flight, or a new genome loaded over cached lines  else SLVERR; an index write clears every cache    and idle); top-level index reload test
                                                                      valid bit
R9         medium   Reset in mid-traffic while the far ends are not   rst_n is the ARESETn of all five interfaces, so   top-level reset in mid-traffic with    see below
                    reset: a stale R beat reaches the new owner of an the far ends reset too; an orderly stop waits for the slave models reset, and a register
                    ARID                                              ENGINE_IDLE. No timed quiet window, because no    access in the first cycle after reset
                                                                      response age can be bounded
R10        high     A repeat seed starts 128 walks on one line; with  Targets chained by a next pointer per requester   cache merge storm of 128 requests on   see below
                    eight targets per MSHR most go as direct reads to slot, so a merge never fails while the line is   one line; locate performance test at
                    one port                                          in flight                                         s = 5 with repeat seeds
R11        high     Fill presence checks take tag read bandwidth and  Only MSHR reads fill; direct reads never fill, so assertion that a set never holds one  see below
                    the SMEM port rate falls to about 0.67            no presence check; tags in 1R1W files, valid bits tag twice; performance tests
                                                                      in flops
R12        high     One-port context RAMs allow 0.5 events per cycle  Step results in their own 1R1W array, state in    SMEM performance test (reads per port  not built
                    against 0.73 steps per cycle per cluster needed   1R1W, list in two banks by context parity         and steps per cycle)
R13        medium   32 epochs with 16-read batches keep only 512      128 epochs                                        performance test with 16-read batches  not built
                    reads in flight
S1         high     Ring 0's host stops reading completions; ring 0   A ring takes an epoch only while its open epochs  result-writer unit test; top-level     see below
                    takes all 128 epochs and ring 1 never starts      plus unread completions fit its completion ring   test with one ring's completions
                                                                                                                        unread
S2         high     With one read per ARID, 1,024 reads in flight     Two reads in flight per ARID with a two-deep      port unit test (two per ID, in order   see below
                    give 0.106 positions per cycle, below 0.12, and   destination queue per ID: 512 per port; the       per ID); locate performance test
                    the SMEM search before locate was not budgeted    locate budget counts the search reads
S3         high     A read with an N has no representation: the read  One context per read; the read RAM keeps an N     top-level SMEM test with Ns in reads   not built
                    RAM holds two bits a base and fragments given     mask beside the bases and the context finds the
                    their own contexts would share one summary        fragments
S4         high     A failed completion-record write is followed by   On a completion write error the index does not    result-writer unit test; top-level     see below
                    an index update, so the host takes the previous   advance; the ring faults, raises its interrupt    completion write error test
                    lap's record as new                               and drains its epochs without completion records
S5         medium   A 25-contig table loaded over a 16,384-contig one A contig count register; entries at or above the walk engine test loading a short table not built
                    is searched through the old upper entries         count compare greater than any position           over a long one
========== ======== ================================================= ================================================= ====================================== =========
