Bucket cache
============

Each cluster has a 64 KB read-only cache of bucket lines (``kn_ocache``). It
holds ``LINES`` lines of 64 bytes in two banks, split on line bit 0, and each
bank is a four-way set-associative cache of ``LINES/8`` sets with its own
pipeline, its own half of the ``MSHRS`` miss registers and its own walker that
answers the targets of a returned line. Each bank sends its own line reads,
so the cache can issue two a cycle, and a lookup enters a bank only with a
place reserved in the cluster's request queue for its line's port. A lane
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
   rsv_room --> both banks               rsv/rel[b] <-- bank b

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

Line reads and port queue reservations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank has its own line-read stream, ``m_mem[b]``, which the cluster's
request path takes into one queue per DRAM port (the port of a line is
``KN_PORT_FOLD(line)``). Because the port is a fixed fold of the address, it
is known before the tag stage. Each bank takes a lookup into an input
register, folds its port on the way in, and lets it enter the tag stage only
when ``rsv_room`` says that its port queue has a place for it. It reserves
that place in the cycle it enters. The input register costs a cycle of
latency, and it keeps the fold and the ``rsv_room`` select off any path from
``s_lk_line`` back to ``s_lk_ready``, which is taken while the register is
empty or its lookup enters. The place is later used by the line read of the
lookup, or given back when the lookup leaves without a read (a hit or a
merge). A fill needs no place. So once a lookup has entered, its read never
waits for room in a port queue. A lookup for a full port waits in the input
register of its bank, and the lookups offered behind it on that bank's port
wait with it, but the hits, misses and fills already inside the bank, the
other bank and the line returns go on.

=============== ====== ======== ==================================================
Port            Width  Dir      Meaning
=============== ====== ======== ==================================================
``rsv_room``    4      in       Port ``p`` can take one reservation from each bank
                                in this cycle (a register of the request path)
``rsv_valid``   2      out      Bank ``b`` reserves a place as its lookup enters
``rsv_port``    2x2    out      Port of that place
``rel_valid``   2      out      Bank ``b`` gives back a place it did not use
``rel_port``    2x2    out      Port of that place
``m_mem_valid`` 2      out      Line read of bank ``b`` (tag kind MSHR or DIRECT)
``m_mem_ready`` 2      in       Taken by the request path
``m_mem_line``  2x34   out      Line address
``m_mem_tag``   2x13   out      Request tag
=============== ====== ======== ==================================================

Every reservation is used by exactly one ``m_mem`` handshake of its bank on
its port, or given back by exactly one ``rel_valid`` pulse. The pulse comes
from a register, one cycle after the lookup's data stage. ``rsv_valid``
depends on ``s_lk_valid`` and ``s_lk_line`` in the same cycle, and
``s_lk_ready`` on ``rsv_room`` and ``s_lk_line``. The request path may hold
``m_mem_ready`` low only while it gives the path to a sample or 12-mer read,
so the bank's four-entry request queue drains on its own.

For example, a lookup of line 0x1234 enters bank 0 while ``rsv_room[1]`` is
set (the fold of 0x1234 is 1) and reserves a place on port 1. If it hits, bank
0 pulses ``rel_valid[0]`` with ``rel_port[1:0] = 1`` three cycles after the
lookup entered. If it misses and allocates an MSHR, its MSHR read leaves on
``m_mem[0]`` and uses the place.

MSHR reserve for walks
~~~~~~~~~~~~~~~~~~~~~~

The walks of one seed start on adjacent rows of its interval, and LF keeps
rows that share their preceding symbol adjacent, so a group of up to a few tens
of walks asks for the same bucket line within a few hundred cycles. An MSHR
turns the group's lookups into one DRAM read, but only if one is free when the
first walk of the group misses. If none is, every walk of the group goes
direct and each one costs a DRAM read. On the locate mix a walk MSHR serves
about six walk lookups. Search misses rarely merge (under 1% of them do), yet
without a limit they took almost half of the MSHRs allocated.

We therefore keep the last ``RESERVE`` free MSHRs of each bank for walk
lookups. The walk bit is the top bit of the requester slot.

=================== ===================== ==================================
Miss of             MSHR of its line      No MSHR of its line
=================== ===================== ==================================
a context (search)  merge                 allocate if more than ``RESERVE``
                                          MSHRs are free, else direct
a walk              merge                 allocate if any MSHR is free, else
                                          direct
=================== ===================== ==================================

``RESERVE`` is a parameter of ``kn_ocache`` and counts MSHRs of one bank. Its
default is ``MSHRS/8``, which is 8 of the 32 MSHRs of a bank at full size and
0 at the small sizes of the top-level tests, where the rule is then the plain
one. With 8, a search miss that finds 9 free MSHRs takes one and a search miss
that finds 8 goes direct, while a walk miss takes one of the 8. A lookup of
either kind for a line whose MSHR a lookup of the other kind allocated merges.
A value of 0 gives every miss any free MSHR. The bank keeps a count of its
free MSHRs, updated with each allocation and close, and registers whether it
is above ``RESERVE``, so the data stage adds one gate to its choice.

The reserve was chosen on the locate mix (``make test-top-perf-locate``) with
one request queue per DRAM port in ``kn_top``. The window figures are the
test's, and the last column is its whole run from the first doorbell to the
last completion:

======== ========= ========== ====== ======== ======== ===========
RESERVE  Positions DRAM reads Hit    Direct   DRAM     Positions a
         a cycle   a position rate   reads    reads    cycle, whole
                                                       run
======== ========= ========== ====== ======== ======== ===========
0        0.0590    44.5       0.144  88,458   131,503  0.0631
4        0.0595    40.2       0.158  80,908   119,841  0.0626
8        0.0627    39.0       0.149  87,904   122,348  0.0583
16       0.0634    40.5       0.122  102,397  128,415  0.0583
======== ========= ========== ====== ======== ======== ===========

The checker's miss statistics (``make test-top-perf-locate
SIM_FLAGS=+ocache_stats``) show what changes. Over the
whole run and all eight banks, with a reserve of 0, walk misses allocated
400,681 MSHRs and went direct 199,657 times, 107,237 of them for a line that
another direct read had fetched in the 300 cycles before. With 8, walk misses
went direct 24,940 times. Search misses paid for it. They allocated 194,511
MSHRs instead of 339,323, so fewer search lines were cached and search hits
fell from 455,101 to 385,906. The whole run took 1,705,935 cycles instead of
1,576,536. Its end is a long search tail (the longest read takes 34,451 steps),
and we believe the lost search hits are what slows it, though this was not
traced. The locate target of 0.12 positions a cycle is not met at any value.
The ports stay near 0.6 reads a cycle, well below their limit, so the locate
rate is bounded elsewhere than in the DRAM reads.

On SMEM jobs (``make test-top-perf-smem``, same port queues) the reserve does
not lower the port rate. The bucket reads a cycle per port were 0.856, 0.834,
0.837 and 0.842 with a reserve of 0 and 0.886, 0.859, 0.866 and 0.864 with 8,
with 3.13 and 3.19 steps a cycle. The hit rate fell from 0.117 to 0.108.

Walk misses with no MSHR free
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A walk miss that finds no MSHR of its line and none free is read directly, as
a search miss is. We also built the other choice, in which such a walk waits
for an MSHR while holding only its slot. The waiting walks were kept in a list
linked through the next-pointer RAM (each row holding the next slot and its
line) and offered again as lookups, first in turn with the lookup port while
an MSHR was free and otherwise whenever the port was idle, so that the rest of
a group merged into one read. Both ran on the locate mix with the checker's
statistics limited to the test's window (``make test-top-perf-locate
SIM_FLAGS="+ocache_stats +ocache_stats_from=120254 +ocache_stats_to=170347"``),
with the single line-read stream of the cache at the time:

=============================== ============ ============
Figure                          Direct read  Wait for an
                                             MSHR
=============================== ============ ============
Positions a cycle               0.0919       0.0903
DRAM reads a position           29.7         28.9
Hit rate                        0.073        0.089
MSHR merges (search, walk)      162, 96,531  142, 96,611
Direct reads (counter 6)        110,295      102,763
of them walk misses             9,458        0
Walk misses that waited         0            28,511
=============================== ============ ============

On a second genome (the same target with ``+model_seed=500``) the figures were
0.0929 and 0.0908 positions a cycle, and 28.4 and 29.1 DRAM reads a position.
With the two read streams and the cluster's request path of one queue per
port, the first genome gave 0.0964 and 0.0926 positions a cycle, and 27.8 and
28.2 DRAM reads a position. Waiting lost positions in every run, so it was
removed. The statistics show
why it could not gain much. Walk misses that went direct were only 9,458 of
the 136,702 DRAM reads of the window, while search misses read directly
100,838 lines, because the walks keep the MSHRs busy. A waiting walk also
holds its walk slot, so fewer walks are in flight.

Line returns
------------

The cache takes up to two returns a cycle, one on each input. Input ``b``
carries the returns of tag kind MSHR whose MSHR number has bit 0 equal to
``b`` (the bank's own MSHRs) and the returns of tag kind DIRECT whose slot
has bit 1 equal to ``b`` (the lane the answer leaves on). The cluster's fill
path steers them so, and the checker asserts it. An MSHR return goes into
one of four fill-buffer entries of its bank, and ``s_fill_ready[b]`` stays
low while that buffer is full. A direct return goes into the four-entry
direct buffer of its lane and is answered from there, and
``s_fill_ready[b]`` stays low while that buffer is full. A return of any
other kind is taken and dropped. The error class of a return is fixed on
arrival:

=============================== ============== ==================================
Return                          Answer error   Cached
=============================== ============== ==================================
``s_fill_err[b]`` not OK        that error     no (tag row and data not written)
reserved bits 511:416 not zero  FORMAT         no
otherwise                       OK             yes (MSHR returns only)
=============================== ============== ==================================

A failed MSHR line still passes the pipeline as a fill, so that it closes its
MSHR in order, and every target gets the error. The next lookup of that line
misses and reads it again.

Once the fill has closed its MSHR, the bank's walker answers the chain from
head to tail, one target a cycle, with the data and error of the fill-buffer
entry. The entry is freed when the tail's answer has left. Targets never take a
lookup slot, so a 128-target merge costs one fill slot in the pipeline.

Lane switch and flow control
----------------------------

Each lane takes one answer a cycle from five sources: the lane's hit queue of
each bank, the two walkers (when their current target is on that lane) and the
lane's direct buffer. The choice is round-robin, so a waiting source is served
within five cycles, and the answer leaves through a register. Because each
lane has its own direct buffer, a direct answer waiting for a busy lane never
holds back one for the other lane. Hit queues are split by lane so that a hit
waiting for a busy lane does not hold back one for the other lane.

A lookup enters the tag stage only when both hit queues of its bank and its
bank's request queue have room for every lookup already in the pipeline
(credits), so nothing after the tag stage ever stalls. What waits on what:

=============================== ===============================================
Path                            Waits on
=============================== ===============================================
Lookup (``s_lk_ready``)         the input register: empty, or its lookup
                                entering the tag stage
Tag stage entry                 a waiting fill, hit-queue and request-queue
                                room, ``rsv_room`` of its line's port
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

``busy`` is high while any operation is in a pipeline, any MSHR is valid, any
direct read is outstanding (counted from ``m_mem`` to ``s_fill``, up to two
returns a cycle), a release
is on its way, or any queue, buffer or output register holds an entry. Every
reservation has been used or given back once ``busy`` is low. All valid and ready outputs are low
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
often in flight together. A lookup that finds no room in its port queue does
not enter, which the bank cannot tell from no lookup at all, so room is not a
separate choice in the model. The model has no input register and one shared
direct buffer. The bank's fill protocol is unchanged by the two return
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
directed traffic. Its model of the cluster's request path keeps one queue of
eight places per port, counts the places taken by queued reads and
reservations, raises ``rsv_room`` for a port while two places are left, and
sends one read a cycle from each port to a memory model with random latency,
out-of-order returns, SLVERR and lines with reserved bits set. ``m_mem_ready``
is random per bank. Every answer is checked against the line contents, its
slot and its lane, and every lookup must be answered exactly once. At every
drain the reservations must equal the releases plus the reads, and no place
may stay reserved.

The bound checkers (``kn_ocache_chk`` and ``kn_ocache_bank_chk``) check the
handshakes, reset outputs, one answer per lookup, no tag twice in a set, one
MSHR per line, the free-MSHR count, direct reads only when the miss may take
no free MSHR, no search allocation inside the reserve, queue room, and that
every MSHR target is answered exactly once by the walker. For the
reservations they check that a bank reserves only on a port with room, that
every read and every release finds a place held by its bank on its port, and
that no place is held while the cache is idle. For the line returns they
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
   * - One port queue held full, with MSHR reads held for other ports
     - the lookup for the full port stays at the bank's input, while the other bank's misses for other ports, a hit and the held fills go on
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
tag select came within 35 ps. The path from ``s_lk_line`` through the port
fold and the ``rsv_room`` select out to ``s_lk_ready`` and ``rsv_valid``
came within 1 to 57 ps, because synthesis mapped the fold as a row of full
adders, so each bank now
folds the port into its input register. Small changes move these figures by
about 80 ps. The direct buffers are FIFOs because, as skid buffers, their
entry enables hung on the lane grant.
