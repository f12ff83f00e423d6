Bucket cache
============

Each cluster has a 64 KB read-only cache of bucket lines (``kn_ocache``). It
holds ``LINES`` lines of 64 bytes in two banks, split on line bit 0, and each
bank is a four-way set-associative cache of ``LINES/8`` sets with its own
pipeline, its own half of the ``MSHRS`` miss registers and its own walker that
answers the targets of a returned line. Each bank sends its own line reads,
so the cache can issue two a cycle, and every lookup comes with a place
that ``kn_occ`` reserved in the cluster's request queue for its line's port
when it picked the lookup. A lane
switch after the banks sends every answer to ``kn_occ`` on lane ``slot[1]``
(the context or walk number's bit 0). The bank pipeline is in
``kn_ocache_bank``, its MSHRs in ``kn_ocache_mshr`` and its walker and
next-pointer RAM in ``kn_ocache_chain``. ``kn_ocache`` holds the two banks, the
two line-return inputs, a direct-read buffer per lane and the lane switch.

.. code-block:: text

   s_lk[0] --> bank 0 --+-- hit queue, lane 0 --+
                        +-- hit queue, lane 1 --+     +--> lane 0 (m_rsp[0])
                        +-- target walker ------+-----+
   s_lk[1] --> bank 1 --+-- hit queue, lane 0 --+     +--> lane 1 (m_rsp[1])
                        +-- hit queue, lane 1 --+
                        +-- target walker ------+
   s_fill[0] --+-- MSHR: fill buffer, bank 0
               +-- DIRECT: direct buffer, lane 0 ----> lane 0
   s_fill[1] --+-- MSHR: fill buffer, bank 1
               +-- DIRECT: direct buffer, lane 1 ----> lane 1
   bank 0 request queue --> m_mem[0]     bank 1 request queue --> m_mem[1]
   rel[b] <-- bank b (a place given back)

Bank pipeline
-------------

A bank runs one slot a cycle through four stages, in order. A slot carries a
lookup, a fill, or both, and when it carries both the fill comes first in
pipeline order. A fill therefore does not cost a lookup its cycle, and a bank
whose every lookup misses and allocates can take a lookup and a fill in the
same cycle.

======== ========================================================================
Stage    Work
======== ========================================================================
Tag      Lookup: read the set's tag row and valid bits. Fill: choose the victim
         (the lowest invalid way, else the set's round-robin pointer), set its
         valid bit, read its set's row from the second copy of the tag file
Compare  Lookup: compare the four tags, pick the hit way. Fill: write the tag
         row back, into both copies, with the victim's tag replaced
Data     Hit: read the data array. Fill: close the MSHR, pass its chain to
         the walker, and write the line into the data array, or queue the
         write when the port is taken. Miss: merge into the MSHR of the line,
         else allocate one if the reserve allows, else send a direct read
Output   Hit: the line goes into the hit queue of its lane
======== ========================================================================

The tag macros have no write mask, so a fill rewrites the whole row of its set
one stage after reading it. The lookup and the fill of one slot read two
copies of the tag file, which every fill writes, so neither waits for the
other. An operation right behind the fill read its row before that write, so
the compare stage takes the row from the fill one stage ahead when the sets
match. A lookup that shares its slot with a good fill of its own set sees the
fill's tag in the victim way. Its tag stage compares the two tags and the
compare stage uses that result for the victim way, so a lookup of the
evicted line misses and a lookup of the filled line hits. With that
forwarding, every operation sees tags, valid bits and MSHRs in pipeline
order. A hit that entered before a fill reads the old line, because it
reaches the data stage before the fill's line can be written. A lookup after
the fill sees the new tag and hits. A miss ahead of the fill reaches the
data stage first and joins the chain before the fill closes the MSHR. No
lookup after the fill can join that chain, because it either hits or, after
a failed line, finds no MSHR and allocates a new one or goes direct. The
MSHR search of a lookup leaves out the MSHR that the fill of its own slot
closes.

The data array of a bank is one single-port RAM of ``LINES/2`` entries of 512
bits, addressed by set and way (four 256x256 macros at full size). A hit in
the data stage always gets the port. A fill whose slot holds a hit, or that
finds earlier writes still waiting, puts its write into a four-entry write
queue, which writes in order in the cycles without a hit. A later hit of a
way whose write is still queued, or that the fill of its own slot writes,
takes the line from the fill buffer instead of the array, from the youngest
such write (the read in the output stage selects between the array and the
fill-buffer entry). A fill enters the tag stage only while the write queue
has a place for it and for every good fill ahead of it in the pipeline, and
a lookup waits under the same condition, so that while the queue is full a
cycle without a hit reaches the data stage and a write drains.

For example, in cycle 10 a lookup of line 0x0102 enters beside the fill of
line 0x2340, and the fill takes way 2 of set 0x20. In cycle 12 the lookup
hits way 1 of its set and reads the array, so the fill's line goes into the
write queue, and a lookup of 0x2340 in cycle 11 hits way 2 in cycle 13 and
takes the line from the fill buffer, because that hit takes the port in
cycle 13 too. The queued write goes into the array in the next cycle whose
data stage holds no hit.

The tag file is one 1R1W RAM of ``LINES/8`` rows of four tags per copy, and
the valid bits are flops, cleared together by ``invalidate``. A lookup in the
cycle of ``invalidate`` already misses.

Misses and MSHRs
----------------

The MSHRs are split between the banks: bank ``b`` owns MSHR numbers whose bit
0 is ``b``, so a miss only ever searches the ``MSHRS/2`` entries of its bank.
With the default of 64 each bank has 32.

======== ============== =======================================================
Field    Width          Meaning
======== ============== =======================================================
valid    1              The line is in flight
line     33             Line address without the bank bit
head     ``SLOT_W``     Latest target, where the walker starts
tail     ``SLOT_W``     First target (the allocating lookup), where it stops
======== ============== =======================================================

A miss whose line has an MSHR writes the old head into its own entry of the
bank's next-pointer RAM (one entry per requester slot, ``2^SLOT_W`` entries)
and becomes the new head. A merge never fails while the line is in flight,
whether the requester is a context or a walk. A miss with no MSHR for its line
takes the lowest free one and sends a line read with tag kind MSHR, subject to
the reserve below. A miss that may not allocate sends a direct read (tag kind
DIRECT, index = slot). A direct read never fills, so a line in flight never
has more than one MSHR and no fill meets its own tag.

For example, three contexts asking for line 0x1234 at full size make one DRAM
read. The first allocates a free MSHR of bank 0, say number 4 (tag 0x0004), the
second and third merge, and the chain runs from the third back to the first.

Walk misses with no MSHR free
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A walk miss that finds no MSHR free is read directly. We measured it again
against waiting for an MSHR with ``make test-top-target-locate`` (window
cycles 120,254 to 170,347, counts summed over the eight banks with
``+ocache_stats``). The waiting copy was a scratch build of the same RTL in
which such a walk gives its place back and waits holding only its slot. A
place that a hit or merge on the same port gives back, while an MSHR is
free, passes to the oldest waiting walk of that port, which then enters the
tag stage ahead of the input register and holds that place like any lookup,
so no waiting walk holds a place. Its wait list was written for the
measurement only, and a walk could wait for ever on a port that gives no
place back, which the unit testbench's drain reached.

========================== =============== ===============
Figure                     Direct read     Waiting walk
========================== =============== ===============
Positions a cycle          0.1365          0.1299
DRAM reads a position      23.7            21.4
Walk merges                136,345         123,110
Walk direct reads          19,679          758
Walk hits                  19,619          42,277
Search direct reads        109,555         101,490
========================== =============== ===============

Waiting saves 10% of the DRAM reads, but the walks that wait hold their
slots longer and the engine locates 5% fewer positions, so the direct read
is kept. Both runs were made on the RTL with the fills sharing their slots,
before ``s_fill_ready`` asked for room in both buffers. With that change
the same target run gives 0.1338 positions a cycle and 24.4 DRAM reads a
position, so a return refused for the other buffer's sake costs about 2%.

Line reads and port queue places
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank has its own line-read stream, ``m_mem[b]``, which the cluster's
request path takes into one queue per DRAM port (the port of a line is
``KN_PORT_FOLD(line)``). ``kn_occ`` reserves a place in the queue of the
lookup's port when it picks the lookup, so every lookup that reaches a bank
already holds its place, and the bank never looks at the port queues. The
place is later used by the line read of the lookup, or given back when the
lookup leaves without a read (a hit or a merge). A fill needs no place. The
bank folds the port of each lookup into its input register on the way in,
for the release. A lookup waits in the input register only for the credits
below or for write-queue room, and the hits, misses and fills inside the
bank never wait for a port queue.

=============== ====== ======== ==================================================
Port            Width  Dir      Meaning
=============== ====== ======== ==================================================
``rel_valid``   2      out      Bank ``b`` gives back a place it did not use
``rel_port``    2x2    out      Port of that place
``m_mem_valid`` 2      out      Line read of bank ``b`` (tag kind MSHR or DIRECT)
``m_mem_ready`` 2      in       Taken by the request path
``m_mem_line``  2x34   out      Line address
``m_mem_tag``   2x13   out      Request tag
=============== ====== ======== ==================================================

Every lookup taken on ``s_lk[b]`` brings one place on the port of its line,
which is used by exactly one ``m_mem`` handshake of its bank on that port, or
given back by exactly one ``rel_valid`` pulse. The pulse comes from a
register, one cycle after the lookup's data stage. A walk miss that finds no
MSHR free is read directly, so no lookup ever holds a place while it waits.
The request path may hold ``m_mem_ready`` low only while it gives the path
to a sample or 12-mer read, so the bank's four-entry request queue drains on
its own.

For example, ``kn_occ`` picks a lookup of line 0x1234 for bank 0 and reserves
a place on port 1 (the fold of 0x1234 is 1). If it hits, bank 0 pulses
``rel_valid[0]`` with ``rel_port[1:0] = 1`` three cycles after the lookup
entered the tag stage. If it misses and allocates an MSHR, its MSHR read
leaves on ``m_mem[0]`` and uses the place.


A lookup enters the tag stage only when both hit queues of its bank and its
bank's request queue have room for every lookup already in the pipeline
(credits), so nothing after the tag stage ever stalls. What waits on what:

=============================== ===============================================
Path                            Waits on
=============================== ===============================================
Lookup (``s_lk_ready``)         the input register: empty, or its lookup
                                entering the tag stage
Tag stage entry                 hit-queue and request-queue room, and a
                                place in the write queue for every good fill
                                in the pipeline
Line read (``m_mem[b]``)        ``m_mem_ready[b]`` only
Line return (``s_fill_ready``)  a free entry in its bank's fill buffer and
                                room in its lane's direct buffer, whatever
                                the return's kind
Fill into the pipeline          a place in the write queue
Walker and direct answers       the lane switch only
Answers (``m_rsp``)             never stalled
=============================== ===============================================

The return path therefore drains without waiting for any lookup or request.
A fill waits for the write queue only while hits hold the data port, and the
queue empties once lookups stop entering.

Sizes
-----

========================= ================ ======================================
Item                      Value            Note
========================= ================ ======================================
Hit queue                 4 per lane, bank 523 bits an entry, flops
Request queue             4 per bank       line and tag, one stream per bank
Fill buffer               8 per bank       512-bit line, error, line address
Chain queue               8 per bank       head, tail, fill-buffer entry, error
Write queue               4 per bank       set, way, fill-buffer entry
Direct buffer             4 per lane       slot, line, error, flops
========================= ================ ======================================

``invalidate`` is meant for an idle cache, as the index registers only take
writes while the engine is idle. A fill already past the tag stage when it
arrives still writes its line.

``busy`` comes from a register and follows the cache's state one cycle late,
like the busy output of every unit. It is high in the cycle after any
operation is in a pipeline, any MSHR is valid, any direct read is
outstanding (counted from ``m_mem`` to ``s_fill``, up to two returns a
cycle), a release is on its way, or any queue, buffer or output register
holds an entry. Each bank registers its own busy, and ``kn_ocache`` ORs them
with a register of its own terms, so no path has two. Every place that a
lookup brought has been used or given back one cycle before ``busy`` is low.
All valid and ready outputs are low
while ``rst_n`` is low, and a lookup in the first cycle after reset is
accepted.

The bank model
--------------

The cycle-by-cycle bank model (Miss-path models, "Bank model") follows the
plan's bank, and the RTL differs from it in five places. The tag compare, MSHR
search and fill tag write are spread over three stages instead of one, with
every tag access in the tag and compare stages and every MSHR access in the
data stage, so the order of operations is the model's. A fill shares its
slot with a lookup instead of taking the slot alone, and its line write may
wait in a queue behind hits. Fill targets are answered by the walker beside
the pipeline instead of taking a pipeline slot each. Direct returns are
answered from their own buffer instead of passing the bank. A lane conflict
leaves the losing answer in its queue instead of holding the whole bank, and
the credits keep the queues from overflowing.

``dv/murphi/kn_ocache_bank.m`` models the bank as built, cycle by cycle, and
the miss-path models document gives what it holds, what it checks and what
it leaves out ("Bank model as built").

Verification
------------

The testbench in ``dv/units/ocache`` drives both lookup ports with random and
directed traffic. It picks lookups as ``kn_occ`` does, reserving a place in
its model of the cluster's request path, which keeps one queue of eight
places per port and counts the places taken by queued reads and
reservations. A lookup is offered only while its port has a place short of
the last one. The model sends one read a cycle from each port to a memory model with random latency,
out-of-order returns, SLVERR and lines with reserved bits set. ``m_mem_ready``
is random per bank. Every answer is checked against the line contents, its
slot and its lane, and every lookup must be answered exactly once. At every
drain the reservations must equal the releases plus the reads, and no place
may stay reserved.

The bound checkers (``kn_ocache_chk`` and ``kn_ocache_bank_chk``) check the
handshakes, reset outputs, one answer per lookup, no tag twice in a set, one
MSHR per line, the free-MSHR count, direct reads only when the miss may take
no free MSHR, no search allocation inside the reserve, queue room, and that
every MSHR target is answered exactly once by the walker. For the places
they count one per lookup taken on its port, and check that every read and
every release finds a place held by its bank on its port, and that no place
is held in the cycle before ``busy`` is low (``kn_ocache_chk``,
``kn_ocache_bank_props``). For the line returns they
check that each input carries only MSHR returns of its own bank and direct
returns of its own lane, and that no more direct returns arrive than direct
reads are in flight. For the bank's input register they check that
``s_lk_ready`` is high exactly when the register is empty or its lookup
enters the tag stage.

With ``+ocache_stats`` the bank checker prints its hits, merges, allocations
and direct reads by requester kind and the mean number of free MSHRs. The
counts cover the whole run and are printed at its end, unless
``+ocache_stats_from=N`` and ``+ocache_stats_to=M`` limit them to clock cycles
N to M-1 from the start of the simulation, when they are printed at cycle M.
For the locate performance test the window of its own counters is cycles
120254 to 170347. ``make test`` runs eight configurations, all but one from a
random start state:

============================ ========= ======== ======= ======= =====================
Test                         Contexts  Lines    MSHRs   Reserve Traffic
============================ ========= ======== ======= ======= =====================
``test-ocache-small``        8         64       2       0       all directed, random
``test-ocache-small-top``    8         64       2       0       the same, other seed
``test-ocache-mid``          32        128      8       2       all directed, random
``test-ocache-full``         512       1024     64      8       all directed, random
``test-ocache-full-random``  512       1024     64      8       random only, 12 rounds
``test-ocache-xstart``       8         64       2       0       all, from unknown state
``test-ocache-miss-rate``    512       1024     64      8       miss rate only
``test-ocache-fill-rate``    512       1024     64      8       return rate, paired returns
============================ ========= ======== ======= ======= =====================

The directed cases, with the counterexample of the miss-path models that each
one answers (Miss-path models, "Counterexamples"):

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Case
     - Checks
     - Counterexample
   * - Merge storm of 128 lookups (32 at small size) on one held line: good, SLVERR and bad reserved bits
     - one DRAM read and every lookup answered; with SLVERR or FORMAT every target errs, and the next lookup reads the line again
     -
   * - Search misses on as many lines as a bank has MSHRs, then walk misses, then merges of both kinds with every MSHR busy
     - the last ``RESERVE`` search misses go direct with MSHRs free, walk misses take those MSHRs and then go direct, every merge merges, and only MSHR lines are cached
     -
   * - More lines than MSHRs in one bank (walk slots)
     - the rest go direct, merges still merge, and direct lines are not cached
     - direct reads fill
   * - Fill into a full set under a stream of hits, for every line and six return offsets
     - the checker sees a fill take the way of a hit in flight, and every hit gets its own line
     - fill writes its data when it enters the bank
   * - Both banks answer one lane for 200 lookups
     - every lookup answered once
     - switch with no stall
   * - Lookups of a line every cycle across its fill
     - the line is read once, and a merge lands right ahead of the fill
     - tag file read one cycle early, not forwarded
   * - Lines returning into full fill buffers while they are looked up again
     - every line read once, with returns held back at full size
     - MSHR freed when the line returns
   * - Misses on a line while its fill answers a chain of three, good and SLVERR
     - every lookup answered, and a good line read once
     - merges accepted while a fill answers its chain
   * - Invalidate, and a lookup in its cycle
     - no line of the old index survives
     -
   * - A group of 32 walks (fewer at small size) on one line, with one MSHR free and with every MSHR busy
     - one read with an MSHR free, one direct read a walk with none
     -
   * - Every MSHR taken and one port queue held full up to its last place
     - the lookup for the full port is not picked, while the other bank's walk misses go on as direct reads and a hit goes on
     -
   * - ``m_mem_ready`` held low on one bank for 200 cycles, then on the other
     - the other bank's reads and the held bank's hits go on, and nothing is lost
     -
   * - Bursts of 48 MSHR and then 320 mostly direct reads held and released at once, with 6% bad lines and 12% SLVERR
     - returns arrive on both inputs in one cycle in every pairing (two MSHR, MSHR and direct, two direct) and with an error, and every answer is right
     -
   * - A burst of 320 reads whose direct returns are all of lane 0
     - lane 0's direct buffer fills and input 0 is refused (at full size), and nothing is lost
     -
   * - Reset in mid-traffic, and lookups in the first cycle after it
     - outputs low in reset, the new lookups answered
     -

The hit-only case measures the lookup rate of the two banks with random lanes.
It must reach 1.5 lookups a cycle, the rate the locate mix needs, and
``make test-ocache-full`` gave 1.68. The rest of the two-lookup peak is lost
when both lanes' queues of a bank fill while the other lane is idle.

The miss-only case looks up lines that are never cached. At full size it first
offers a lookup to each bank every cycle with the line returns held, over 400
cycles, which the free slots last for, and the two banks must issue at least
1.4 line reads a cycle. ``make test-ocache-miss-rate`` gave 1.99. The case
then runs 3,000 cycles with 10 to 30 cycles of memory latency, which must
reach 1.4 at full size and 0.75, the port rate of the requirements, at every
size. It gave 1.99 at full size, where 24% of the reads are MSHR reads
because the two return inputs, one return a cycle each, hold the reads back
and the MSHRs run out. ``make test-ocache-small`` gave 1.10 with its two
MSHRs. A last window at full size offers lookups on 75% of cycles with 1 to
6 cycles of latency, so that the MSHRs free up in time and nearly every miss
allocates one and is filled beside the lookups. It must reach 1.4 and gave
1.48, about the rate offered, with 98.5% of the reads MSHR reads. Before a fill
could share its slot with a lookup, each MSHR return took its bank's tag
stage for a cycle, and the 10-to-30-cycle window gave 1.00.

The return-rate case (``make test-ocache-fill-rate``) holds a burst of reads
at the memory and releases it at once. With only MSHR returns (48 lines) the
two inputs take 1.66 returns a cycle, and with 48 MSHR and 464 direct
returns, close to the locate mix, 1.96. Both must reach 1.4. A fill-buffer
entry stays busy from its arrival until its line is written and its last
target has left, about six cycles, and each bank has eight. With four
entries the MSHR returns reached 1.12. The same run gives the paired and
backpressure cases above.

Every test prints how many slots held a fill and a lookup together, how many
of those were in one set, how many fill writes were queued, and how many
hits took their line from the fill buffer, in all and from the fill of their
own slot, and a test of all cases or of random traffic fails when one of
these is never reached. ``make test-ocache-full-random`` gave 40,200 paired
slots, 18,003 of them in one set, 14,532 queued writes and 2,600 hits from
the fill buffer, 1,661 of them from their own slot, with every answer
checked against the line contents.

Synthesis
---------

``make synth UNIT=kn_ocache`` synthesizes the whole cache at full size at the
slow corner, with the arrays over 4,096 bits in macros.

=============================== ==============================================
Figure                          Value
=============================== ==============================================
Slack with estimated layout     +20.2 ps at 2,083 ps
Worst setup slack (netlist)     -1,109 ps, wires by fan-out alone and no
                                buffers (does not gate)
Area                            58,549 um2
Macros                          8 fakeram7_256x256 (data), 80
                                fakeregfile_64x64 (two tag files a bank and
                                the next pointers)
Cells                           117,272, of which 31,123 registers
=============================== ==============================================

With the estimated layout the path nearest the limit runs from
``s_fill_valid[1]`` to bank 1's fill-buffer use flags. The netlist figure comes from a bank's
``s_lk_ready``, whose hit-queue credit drives 34 loads unbuffered.
``s_fill_ready`` asks for room in both buffers of its input, because with a
select on the return's kind the path from ``s_fill_tag`` to ``s_fill_ready``
missed the clock by 99 ps, with no limit of its own among the port-to-port
paths. The direct-read counter counts sends and returns a cycle late,
because with two returns a cycle its adder behind the request queue's tag
select came within 35 ps. Each bank folds the port into its input register,
because synthesis maps the fold as a row of full adders. Small changes move
these figures by about 80 ps. The direct buffers are FIFOs because, as skid
buffers, their entry enables hung on the lane grant.
