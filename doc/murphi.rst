Miss-path models
================

The miss path of the bucket cache is a protocol: lookups, MSHRs with chained
targets, direct reads, the memory port's ARIDs, fills, errors and abort all
meet on the same lines and slots. We check it in three small Murphi models. ``dv/murphi/kn_miss.m`` follows the messages
between requesters, one cache set, its MSHRs and the port. ``dv/murphi/kn_bank.m``
follows one cache bank's pipeline cycle by cycle, with the lane switch and the
partial buffers behind it, as the plan has it. ``dv/murphi/kn_ocache_bank.m``
follows the bank as built. All three run at the smallest sizes where requests
collide, and all are checked exhaustively.

``make model`` generates each verifier with rumur, compiles it with
``-O2 -mcx16`` and runs it. It prints one line per run and fails on any
error, on a deadlock, on a run longer than five minutes (``MODEL_TIMEOUT``,
in seconds) or when rumur is not installed. It is not part of CI. The
message model and the bank model run at two sizes and the bank model as
built at four. Each further run sets one constant of its model to another
value, and each run has its own target, ``make model-<run>``.

=================================== ================================== ========== ====== ========
Make target                         Size                               States     Time   Result
=================================== ================================== ========== ====== ========
``model-kn_miss``                   two ARIDs                          1,388,632  29 s   no error
``model-kn_miss-one-id``            one ARID (``ID_COUNT`` 1)          691,864    12 s   no error
``model-kn_bank``                   contexts 0 and 1, one per lane     2,065,326  66 s   no error
``model-kn_bank-one-lane``          contexts 0 and 2, both on lane 0   1,061,846  33 s   no error
``model-kn_ocache_bank``            three slots, one set of one way,   117,936    10 s   no error
                                    two ports of three places, two
                                    hit-queue entries a lane
``model-kn_ocache_bank-one-hit``    one hit-queue entry a lane         81,788     7 s    no error
                                    (``HIT_DEPTH`` 1)
``model-kn_ocache_bank-mem-stalls`` ``m_mem_ready`` free to fall       125,838    14 s   no error
                                    (``MEM_STALLS`` 1)
``model-kn_ocache_bank-other-bank`` the other bank on both lanes       232,889    53 s   no error
                                    (``OTHER_LANES`` 2)
=================================== ================================== ========== ====== ========

The figures are from one ``make model`` with two verifier threads
(``MODEL_THREADS=2``), while other jobs held the load average of the
eight-core machine between 2 and 7. Idle fields are undefined in every
model, so a free slot or MSHR has one state.

Most of a run's time can go into rumur's final liveness pass. It runs on
one thread and, pass after pass, fires every enabled rule of each state
whose drain is not yet shown, so a rule parameter whose choice changes
nothing costs far more than the states suggest. The bank model as built
therefore offers a line return only where a read of that kind is out or
enters its port queue in the same cycle, and its stall and other-bank
parameters range only over what their constants allow. Without the other
bank, the switch pointer's turn for that bank is the hit queue's turn, so
the model folds the two. Before these changes ``make model-kn_ocache_bank``
took 57 s for 126,096 states at a load average of 0.4, with one hit-queue
entry a lane, and 686 s on a machine loaded about three times over.

Message model (kn_miss)
-----------------------

The model has one context with its two requester slots (half 0 and half 1)
and one walk with its slot, two lines that map to one four-way set (two ways
are modelled), one MSHR, and a port with two ARIDs of two reads each. The
second run has one ARID, so three slots compete for two reads in flight and
the port runs out of IDs. A context issues a one-bucket step (half 1) or a
two-bucket step to two different lines; a walk issues one-bucket steps.
Either can be aborted at any time.

A lookup is one atomic event here: hit, merge into the MSHR of its line,
allocate a free MSHR, or go direct. The port gives a read any ID with fewer
than two reads outstanding and keeps a two-deep destination queue per ID. The
memory returns the oldest read of any ID, as SLVERR or OK; SLVERR stands for
every failed line, so a line with nonzero reserved bits behaves the same. The
R channel holds its beat until it is accepted. A beat for an MSHR waits while
the one-entry fill queue is full, and every beat behind it waits too. A fill
writes a way chosen freely (any victim policy) and takes the MSHR's chain,
which frees the MSHR, then answers the chain one target per step while
lookups go on.

Checked properties:

* a response reaches only a slot that waits for that kind of response, with
  the line that slot asked for, and never a slot reused since the read was
  issued (a ghost bit per slot toggles on every request);
* no set holds one tag twice, no line has two MSHRs, and no line in flight is
  cached;
* every read on the port belongs to a waiting MSHR or direct requester;
* from every state, everything can drain: all slots idle, all MSHRs free, all
  IDs returned (a rumur liveness property), and no state is stuck.

The model leaves out the pipeline timing (the bank model has it), cache
invalidation by an index write, 12-mer and sample reads, more than one
cluster or port, and reset.

Bank model (kn_bank)
--------------------

The model has one bank in full and the other bank as an output register that
may answer its halves in any cycle with the right data. Two contexts issue
one-bucket steps or two-bucket steps whose halves are both in this bank or
split between the banks. In the first run the contexts sit on different
lanes, so the switch crosses; in the second both sit on lane 0, so they
compete for one lane and one partial buffer. There are two lines in one set
with two ways, one MSHR, and a one-entry fill queue fed by the memory at any
time. Each firing of the ``clock`` rule is one cycle: the switch, both lane
stages, the data stage, the tag stage and the input all advance together, and
the cycle's choices (which lookup is offered, which way a fill takes) are rule
parameters.

The bank pipeline in the model:

=========== ===============================================================
Stage       Work
=========== ===============================================================
input       A fill pass takes the slot if the fill queue has one ready,
            otherwise the offered lookup enters
tag         Lookup: tag compare, then on a miss the MSHR search (merge,
            allocate or direct). First fill pass: victim choice, tag and
            valid write, the MSHR's chain taken and the MSHR freed
data        Hit: data read on the single port. First fill pass: data write
            to its way. Other passes carry the fill buffer's data
output      Answer to the 2x2 switch, lane by context bit 0
lane 1      Partial buffer read for the context, with the lane 2 write of
            this cycle forwarded
lane 2      First half stored, or second half combined and the step done
=========== ===============================================================

Checked properties:

* every step completes exactly once, both halves with the right data, and a
  half is never combined with itself;
* a hit reads the data of the line it hit (design review finding R3);
* no set holds one tag twice, and a fill never meets its own tag;
* an answer goes only to a slot that waits in the pipeline, on its own lane;
* from every state, every step can complete and the bank can drain.

The model leaves out failed lines (the message model has them), walks and LF
steps, invalidation, the other bank's internals, more than one MSHR and
reset. It was cut down from three contexts (two on one lane, one on the
other), which had not finished after five minutes (27.6 million states); the
two runs at two contexts cover the crossing switch and the shared lane
separately.

Bank model as built (kn_ocache_bank)
------------------------------------

The model follows the bank of the bucket cache document cycle by cycle: the
input register, the four stages with the slot that carries a fill, a lookup
or both (the fill first), the tag-row forwarding from the slot ahead and from
the fill of the lookup's own slot, the valid bits, the write queue of the
single data port with its forwarding to hits, the fill buffer whose entries
free once written and answered, the inject and chain queues, the walker with
its delayed next-pointer write and the RAM output it holds, the hit queues
with their credits, the request queue with its credit, the registered
release, the direct buffer, and the lane switch with round-robin pointers.

Places are taken as ``kn_occ`` takes them: a lookup is picked only while the
registered open bit of its line's port is set, and it takes its place as it
is handed to the bank. The open bit is set when the reads queued on the port
and the places reserved on it leave ``HEADROOM`` places free, the most that
one cycle's picks can take on one port. A place ends in one release (a hit
or a merge, a cycle after the data stage) or is consumed when the lookup's
read enters its port queue, and a port queue sends one read a cycle.

It has three requester slots (two on lane 0, the last of them a walk), two
lines in one set of one way, each line on its own port, one MSHR, two
fill-buffer entries, two write-queue entries, two entries per hit queue, two
in the request queue and three places per port with a headroom of one. The
memory returns any outstanding read in any cycle, good or failed. Its
``RESERVE`` is 1, so the two search slots never allocate the one MSHR and only
merge into the walk's.

A lookup enters the tag stage only with a hit-queue credit on both lanes.
With one entry per hit queue, no two lookups would ever be in the pipeline
together, and a hit would never find a write of its way still queued. The
main run therefore has two entries per hit queue. A lane has only two slots,
so a queue of two can't overflow, and the hit-queue credit is exercised by
the run with one entry (``kn_ocache_bank-one-hit``).

It checks that every answer reaches a waiting slot on its lane with the line
it asked for, that a hit reads the line it hit (from the array, the write
queue or the fill of its own slot), that no fill meets its own tag, that the
tag file matches the tags the pipeline decided, that no queue overflows, the
write queue included, that no port queue holds more reads and places than it
has, that the places held on each port are exactly the lookups in the input
register and the pipeline, the release on its way and the reads in the
request queue, that every line read finds a place held, that every
fill-buffer entry in use belongs to a fill on its way, and that everything
drains from every state.

The sizes against the RTL:

============================== ===================== ======================
Resource                       RTL                   Model
============================== ===================== ======================
Requester slots                ``2^SLOT_W``          3
Sets and ways                  ``LINES/8`` and 4     1 and 1
MSHRs per bank                 ``MSHRS/2`` (32)      1
Fill-buffer entries            8                     2
Write-queue entries            4                     2
Hit-queue entries per lane     4                     2 (1 in ``-one-hit``)
Request-queue entries          4                     2
Places per port                20                    3, headroom 1
Direct buffer                  4 entries per lane    1 entry
============================== ===================== ======================

The uncut model lets ``m_mem_ready`` fall, the port queues hold their reads
and the other bank take either lane, in any cycle and all in one run. The
runs split that up. ``kn_ocache_bank-mem-stalls`` lets ``m_mem_ready`` fall
in any cycle, and ``kn_ocache_bank-other-bank`` lets the other bank take
either lane in any cycle. The other runs keep ``m_mem_ready`` high and never
let the other bank take a lane. Compared with the uncut model, every run
keeps the port queues sending a read every cycle (``SEND_STALLS`` 0),
because port-queue stalls alone multiply the states several times over and
that run would not keep within five minutes on a loaded machine, and no run
combines two of the three stalls.

Compared with the RTL, every run also leaves out the other bank's and the
step slot's picks on the same ports (the headroom is one place), invalidate,
reset, more than one MSHR, set or way, and the error classes (a failed line
is one kind). With one way, every fill and lookup that share a slot are in
one set, and a queued write always has the way of the next hit, so a hit of
another way while a write waits is only reached in the simulations.

Rules for the specification
---------------------------

These are the choices the models forced. Each is checked by a model in the
form given here.

#. A lookup's tag compare and its MSHR search, merge or allocation happen in
   the tag stage. A fill's first pass writes the tag and valid bit, takes the
   MSHR's chain and frees the MSHR in the same stage. Because the stage handles
   one operation per cycle in order, a miss either merges before the chain is
   taken or hits the new tag after it.
#. A lookup in the tag stage must see a tag written by the operation one cycle
   ahead of it. If the tag file is read a cycle before the tag stage, the tag
   stage's write must be forwarded to that read.
#. The fill writes its data one stage after its tag, on the single data port.
   No fill writes the data array before every lookup ahead of it in the
   pipeline has read.
#. A fill answers one target per pipeline slot. The first pass writes the line
   and answers the head of the chain; each further pass enters at the input,
   takes a lookup slot and carries the data from the fill buffer. The next
   pointer of the head is known only at the tag stage, so the second pass
   enters two cycles after the first at the earliest. Targets may be pushed at
   the head of the chain, because no merge reaches an MSHR after its chain was
   taken.
#. The return of a direct read enters the bank as a one-pass fill that writes
   no tag or data, so every answer reaches the lanes through the bank output.
#. A failed line (SLVERR or nonzero reserved bits) makes the same passes as a
   fill and writes nothing. Every target gets the error. A later miss on the
   line allocates a new MSHR and reads the line again.
#. When both banks answer on the same lane in one cycle, the switch passes one,
   alternating per lane, and the other bank holds its whole pipeline for that
   cycle. No stage of that bank moves, and its lookup input and fill queue
   wait.
#. The partial buffer of a lane is read in lane stage 1 and written in lane
   stage 2. The write of the cycle, storing a first half or clearing after a
   combine, is forwarded to a read of the same context. A stored half carries
   its half number.
#. A step ends only when every read it issued has answered, also after an
   error on one half or an abort. Only then are its requester slots reused.
#. An aborted context or walk issues nothing more and is freed at its first
   event after its outstanding reads have answered.
#. Direct reads never fill.
#. The port may give any free ID to a read. Each ID keeps its destinations in
   issue order, and a beat is routed by the oldest one.
#. RREADY falls only while the destination fill queue is full. That beat then
   blocks every beat behind it, so a fill queue must drain without waiting for
   any lookup or request. Fill passes therefore win the bank input.

Counterexamples
---------------

While the rules were chosen, each model was also run with one rule changed.
``make model-variants`` writes these deliberately broken copies into the
build folder (``dv/murphi/variants.py`` holds the edits), runs them, and fails
unless every one ends in a counterexample. Each counterexample becomes a test.
These are deliberate test bugs in copies of the models, never in the models
themselves.

The last four variants break the bank model as built instead of a rule. Each
removes a forwarding path or a credit of the bank, and two of them also set
the constant under which the credit matters (one hit-queue entry, or
``m_mem_ready`` free to fall). Their cases are already driven by the
directed tests of ``test-ocache-small``, named in the table. The RTL was not
run with these faults.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Variant (change)
     - Counterexample
     - Test to write
   * - ``bank_switch_no_stall`` (the switch as first planned, with no stall)
     - Both banks answer context 0 (lane 0) in one cycle, and one answer has
       nowhere to go
     - kn_ocache test: both banks answer contexts of one lane parity in the
       same cycle, for many cycles in a row; every step completes once
   * - ``bank_no_partial_bypass``
     - The halves of context 0 reach lane 0 in consecutive cycles, both are
       stored as first halves, and the step never completes (deadlock)
     - kn_occ test: the halves of one step on one lane in consecutive cycles,
       and the next step's first half right after a combine
   * - ``bank_tag_read_early`` (tag file read a cycle early, not forwarded)
     - A lookup right behind the fill of its line misses, allocates a new
       MSHR and reads the line again; the second fill meets its own tag
     - kn_ocache test: a lookup of a line in the cycle after its fill's tag
       write hits, and no second DRAM read is issued
   * - ``bank_mshr_freed_on_return``
     - A miss between the line's return and its tag write allocates a second
       MSHR, and the line is filled twice
     - kn_ocache test: a miss on a line whose data has returned but whose fill
       is still queued merges; one DRAM read per line
   * - ``bank_data_written_on_entry`` (design review R3)
     - A hit that passed the tag stage reads the fill's line instead of its
       own
     - kn_ocache test: a fill to the way of a pending hit in the same and the
       next cycle
   * - ``miss_merge_during_answers`` (MSHR kept until the last target)
     - A miss pushed at the head of the chain after the fill read it is never
       answered (deadlock)
     - kn_ocache test: misses on a line while its fill answers a chain of
       three targets
   * - ``miss_step_freed_early`` (step ends on an error, other half out)
     - The slot is released while its direct read is still in flight, so the
       late response would reach a reused slot
     - kn_occ test: SLVERR on one half of a two-bucket step while the other
       half is outstanding; the context is not reused before that half returns
   * - ``miss_direct_fills``
     - The line is cached while its MSHR read is in flight, and that fill
       meets its own tag
     - kn_ocache test: with every MSHR taken, a miss goes direct, does not
       fill, and a later lookup of the line misses
   * - ``ocache_no_row_forward`` (the compare stage does not take the row of
       the fill one slot ahead)
     - A lookup of line 0 right behind the fill of line 1 into the only way
       compares the old tag, hits, and reads line 1
     - Same-set test: lookups of every way of a set in the cycles around the
       fill that evicts one of them
   * - ``ocache_no_write_forward`` (a hit reads the array while a write of
       its way is queued)
     - The fill of line 1 shares its slot with a hit on line 1, so its write
       is queued; the next lookup of line 1 hits and reads the old line
     - Random traffic of ``+test=all``, which fails unless some hit takes its
       line from a queued write
   * - ``ocache_no_hit_credit`` (one hit-queue entry, no hit credit)
     - Two hits of lane 0 back to back, and the second reaches the output
       stage while the first still holds the one-entry queue
     - One-lane test: both banks answer slots of one lane for 200 lookups
   * - ``ocache_no_request_credit`` (``m_mem_ready`` free to fall, no
       request credit)
     - Three lookups enter back to back and miss while ``m_mem_ready`` is
       low, and the last finds the request queue full
     - ``m_mem_ready`` test: one bank's ready held low while ten of its lines
       miss
