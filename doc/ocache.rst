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

A bank runs one operation a cycle through four stages, in order. An operation
is a lookup or a fill. A fill that is waiting always wins the tag stage, and
the lookup port's ``s_lk_ready`` is low in that cycle.

======== ========================================================================
Stage    Work
======== ========================================================================
Tag      Lookup: read the set's tag row and valid bits. Fill: choose the victim
         (the lowest invalid way, else the set's round-robin pointer), set its
         valid bit, read the tag row
Compare  Lookup: compare the four tags, pick the hit way. Fill: write the tag
         row back with the victim's tag replaced
Data     Hit: read the data array. Fill: write the line into the data array,
         close the MSHR and pass its chain to the walker. Miss: merge into
         the MSHR of the line, else allocate one if the reserve allows, else
         send a direct read
Output   Hit: the line goes into the hit queue of its lane
======== ========================================================================

The tag macros have no write mask, so a fill rewrites the whole row of its set
one stage after reading it. An operation right behind the fill read the row
before that write, so the compare stage takes the row from the fill one stage
ahead when both are in the same set. With that forwarding, every operation sees
tags, valid bits and MSHRs in pipeline order. A hit that entered before a fill
reads the old line, because it reaches the data stage, where the fill writes,
at least a cycle earlier. A lookup after the fill sees the new tag and hits. A
miss ahead of the fill reaches the data stage first and joins the chain before
the fill closes the MSHR. No lookup after the fill can join that chain, because
it either hits or, after a failed line, finds no MSHR and allocates a new one
or goes direct.

The data array of a bank is one single-port RAM of ``LINES/2`` entries of 512
bits, addressed by set and way (four 256x256 macros at full size). The data
stage issues at most one access a cycle, a read for a hit or a write for a
fill. The tag file is one 1R1W RAM of ``LINES/8`` rows of four tags, and the
valid bits are flops, cleared together by ``invalidate``. A lookup in the cycle
of ``invalidate`` already misses.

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
for the release. A lookup waits in the input register only for a fill that
takes the tag stage or for the credits below, and the hits, misses and fills
inside the bank never wait for a port queue.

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
Tag stage entry                 a waiting fill, hit-queue and request-queue
                                room
Line read (``m_mem[b]``)        ``m_mem_ready[b]`` only
Line return (``s_fill_ready``)  a free entry in its bank's fill buffer, or
                                room in its lane's direct buffer
Fill into the pipeline          nothing
Walker and direct answers       the lane switch only
Answers (``m_rsp``)             never stalled
=============================== ===============================================

The return path therefore drains without waiting for any lookup or request.

Sizes
-----

========================= ================ ======================================
Item                      Value            Note
========================= ================ ======================================
Hit queue                 4 per lane, bank 523 bits an entry, flops
Request queue             4 per bank       line and tag, one stream per bank
Fill buffer               4 per bank       512-bit line, error, line address
Chain queue               4 per bank       head, tail, fill-buffer entry, error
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
plan's bank, and the RTL differs from it in four places. The tag compare, MSHR
search and fill tag write are spread over three stages instead of one, with
every tag access in the tag and compare stages and every MSHR access in the
data stage, so the order of operations is the model's. Fill targets are
answered by the walker beside the pipeline instead of taking a pipeline slot
each. Direct returns are answered from their own buffer instead of passing
the bank. A lane conflict leaves the losing answer in its queue instead of
holding the whole bank, and the credits keep the queues from overflowing.

``dv/murphi/kn_ocache_bank.m`` models the bank as built, cycle by
cycle: the four stages with the tag-row forwarding, the valid bits, the
delayed next-pointer write, the RAM output that the walker holds, the fill
buffer, inject and chain queues, the walker, the hit queues with their
credits, the request queue with its credit, the places held in the port
queues with the registered release, the direct buffer, and the lane switch
with round-robin pointers and the other bank competing on either lane in any
cycle. It has three requester slots (two on lane 0, the last of them a walk),
two lines in one set of one way, each line on its own port, one MSHR, two
fill-buffer entries, one entry per hit queue and two in the request queue. The
memory returns any outstanding read in any cycle, good or failed. Its
``RESERVE`` is 1, so the two search slots never allocate the one MSHR and only
merge into the walk's, and a direct read and an MSHR read of one line are
often in flight together. The model reserves a place as a lookup enters the
bank, where the RTL has ``kn_occ`` reserve it at the pick, before the bank's
input register. A lookup for a port without room is therefore not taken in
the model, which the bank cannot tell from no lookup at all, and the places
the model counts start one step later than those the RTL's checkers count
from the lookup handshake. Room is not a separate choice in the model, which
has no input register and one shared direct buffer. The bank's fill protocol is unchanged by the two return
inputs, but the per-lane direct buffers and the input register are not in
the model, and it was not run again after they were added.

It checks that every answer reaches a waiting slot on its lane with the line
it asked for, that a hit never reads a way that a later fill overwrote, that
no fill meets its own tag, that the tag file matches the tags the pipeline
decided, that queues never overflow, that the places held on each port are
exactly the lookups in the compare and data stages, the release on its way
and the reads in the request queue (so each place is used by one read or
given back once), that every line read finds a place held, and that
everything drains from every state with no place held.

``make model-kn_ocache_bank`` ran it with rumur (``-O2 -mcx16``, two threads),
with ``m_mem_ready`` free to fall in any cycle: 88,289 states in 100 s, no
error. A copy with ``MEM_STALLS`` set to 0, so that ``m_mem_ready`` stays
high, was run by hand with the same options and gave 74,557 states in 170 s on
a busier machine, no error. Two copies of the model run by hand, one that also
gives back the place of an allocating miss and one that never takes a release
back, each ended in a counterexample within a second (the held places no
longer match). It leaves out the free-MSHR counter, which
needs more than one MSHR, and invalidate, reset, more than one MSHR or way, a
second bank's reservations, and the error classes (a failed line is one
kind). Before the reservations were added, a model without the request queue
found a counterexample with the forwarding removed, the credits removed, or
the fill's data write dropped, and with the reserve in place the forwarding
alone was checked again.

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
``make test-ocache-full`` gave 1.69. The rest of the two-lookup peak is lost
when both lanes' queues of a bank fill while the other lane is idle.

The miss-only case looks up lines that are never cached. At full size it first
offers a lookup to each bank every cycle with the line returns held, over 400
cycles, which the free slots last for, and the two banks must issue at least
1.4 line reads a cycle. ``make test-ocache-miss-rate`` gave 2.00. The
case then runs 3,000 cycles with 10 to 30 cycles of memory latency and must
reach 0.75 reads a cycle, the port rate of the requirements. The same test
gave 1.00 at full size and ``make test-ocache-small`` gave 1.10. At this
latency MSHRs free up quickly, so about 80% of the misses allocate one, and
each MSHR return takes its bank's tag stage for a cycle, so a bank whose
every lookup misses looks up one line every two cycles. With one return
input the same case gave 1.58, but only because returns were held to one a
cycle while the reads in flight were still building up.

The return-rate case (``make test-ocache-fill-rate``) holds a burst of reads
at the memory and releases it at once. With only MSHR returns (48 lines) the
two inputs take 1.12 returns a cycle, because a fill-buffer entry stays busy
for about six cycles, from its arrival until its last target has left, and a
bank has four. With 48 MSHR and 464 direct returns, close to the locate mix,
they take 1.95, and the case must reach 1.4. The same run gives the paired
and backpressure cases above.

Synthesis
---------

``make synth UNIT=kn_ocache`` synthesizes the whole cache at full size at the
slow corner, with the arrays over 4,096 bits in macros.

=============================== ==============================================
Figure                          Value
=============================== ==============================================
Worst setup slack (netlist)     +195 ps at 2,083 ps
Slack with estimated layout     +318 ps
Area                            46,344 um2, of which 31,922 um2 macros
Macros                          8 fakeram7_256x256 (data), 36 fakeregfile_128x64
                                (4 tag files, 32 for the next pointers)
Cells                           97,342, of which 25,956 registers
=============================== ==============================================

The path nearest the limit runs from the read pointer of a bank's fill
injection queue to the victim pointers. The direct-read counter counts sends and returns a cycle
late, because with two returns a cycle its adder behind the request queue's
tag select came within 35 ps. Each bank folds the port into its input
register, because synthesis maps the fold as a row of full adders. Small changes move these figures by
about 80 ps. The direct buffers are FIFOs because, as skid buffers, their
entry enables hung on the lane grant.
