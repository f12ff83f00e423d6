Mutant survivors
================

The mutant table (``dv/mutants.tsv``) holds one-line faults in the unit RTL.
They are deliberate test bugs, and each is applied only to a copy of the RTL.
``make mutants-ci`` runs every row of the units listed in
``dv/mutant_units.txt`` against the row's catching test. A mutant is killed
when that test fails through a self-check, an assertion or the cycle
watchdog. A build error or a wall-clock time-out is not a kill.

Drawing rows
------------

``make mutants UNIT=kn_<unit>`` draws a unit's share of the 30 rows with
``shuf`` from a fixed random source, half from control lines (conditions,
valid, ready, state and count updates) and half from the rest. Each drawn
line gets one fault from the fixed operator list in ``scripts/mutants.py``.
A row's catching test is the first test of the file's own part where one
exists (``test-walk-*`` for ``kn_loc_walk.v``), else the first test of the
unit.

A unit whose RTL changed after its share was drawn gets more rows with
``EXTRA=<n>``, and ``FILE=<path>`` draws them from one file only, which may
be a library module or a file of a wrapper unit, with the catching test
given by ``TEST=``. Rows M046 to M059 were drawn this way from the files
that the per-port read path and the cache's shared fill slots changed
(``kn_occ_pick``, ``kn_occ_step``, ``kn_occ_lf``, ``kn_cluster_req``,
``kn_kmer``, ``kn_loc_walk_sample``, ``kn_ocache_bank``,
``kn_ocache_data`` and ``kn_ready_lists``), two from each file with more
than one and half of them from control lines. ``kn_cluster`` and ``kn_lib``
joined ``dv/mutant_units.txt`` for them.

An operator is never applied to a size. The draw skips parameter and
localparam declarations and the parameter lists of instances, and on every
other line it leaves alone replication counts (the pad width of a zero
fill such as ``{(16 - W) {1'b0}}``), ranges and part-select widths, and
``$clog2`` arguments. Such a fault either fails to build or elaborates to
the same netlist, so it tests nothing. Six of the first 33 rows fault such a
site (M005, M011, M014, M018, M020 and M025), three of them survived as
equivalent, and they stay in the table as drawn (M011 has since left with
its line).

Settling survivors
------------------

A mutant that survives is settled in one of three ways. We add a test case
that fails on it, or name an existing test that does. Or a check shows that
the unit with the fault is the design: its elaborated netlist is the same,
or eqy proves that it behaves exactly like the design at its ports. Or, where
no proof can be made, we waive it with a reason. The whole table may hold at
most two waivers.

Equivalence proofs
------------------

``make mutant-proofs`` runs every proof in ``dv/mutant_proofs/``, and
``PROOF=M005`` runs one. For each row it copies ``rtl/`` twice under
``build/survivors/proofs/<id>/``, as gold and as gate, and applies the row to
the gate copy. The row is found by its text. If that text has moved to
another line, the proof says so and goes on, and if it is gone the proof
fails. A row's folder holds a netlist script (``<id>.ys``), an eqy config
(``<id>.eqy``), or both, and each one present must pass.

The netlist check is used where a fault only changes the width of a zero
constant. The script reads the unit with ``read_slang`` at its shipped
parameters, and each copy is then run through ``proc`` and ``opt``, stripped
of its source positions and written as RTLIL. The row passes when the two
files are the same, byte for byte. A check that fails to elaborate or gives
an empty netlist fails. As a check of the method, the M018 script was also
run on a copy whose ``fresh_reg`` resets to 1, and the two netlists differed
in exactly that constant.

eqy cuts both designs at the nets that carry the same name in both and proves
each piece by SAT induction. A proof passes only when eqy finishes and every
piece is proved, so an unknown piece or a time-out fails it. RAMs are mapped
to registers before the proof, so that each word is matched like any other
register. Registers of the gold design start unknown, so the proof covers
what the design does from its first reset on.

M003 and M030 need eqy, because the fault changes what a register holds in
cycles where nothing reads it. For M003 the config leaves the read register
of the partial buffer unmatched, together with the valid and two-bucket flags
of the stage that uses it. The piece that computes the join then holds that
whole stretch of pipeline, and the induction sees that a second half always
follows a read in both designs. M030 leaves ``base_second_reg`` unmatched
together with ``base_valid_reg``, which is loaded in the same cycle. As a
check of the method, the M003 config was run on the lane with the read
enable changed to ``count_valid_reg && !count_two_reg``, a real fault. eqy
could not prove the three join pieces (``join_err``, ``join_high`` and
``join_low``), and the run was stopped there.

The M003 proof takes the lane (kn_occ_lane) alone, at 8 contexts rather than
512. kn_occ reaches the lane only through its ports, and the proof leaves
every lane input free, so a lane that is equivalent at its ports gives a unit
that is equivalent at its own. At 512 contexts each lane's partial buffer
maps to 256 words of flops, and the piece that holds the join took 3.5 GB
and 20 minutes on its own, so the proof of the whole unit did not fit a
shared machine. Run on the whole unit at 8 contexts, eqy was still cutting
it after 8 minutes, with more than 4,000 pieces written, and the run was
stopped there. Within the lane the
number of contexts sets only the depth of the partial buffer, the pending
bits and the step tables and the width of their index. The read enable, the
bypass and the join that the fault touches are the same logic at every size.

M047 leaves ``slot_low_held_reg`` unmatched together with ``slot_valid_reg``
and ``slot_holds_all``. The last is not gated by the valid flag, so a piece
cut at it would take ``slot_high_held_reg`` as a free input and differ.
Induction cannot close the pieces that read the bit, because a full slot
with the two bits apart can wait on a closed low port for any number of
cycles, so M047 uses PDR, which works from the initial state and ends with
a proof or a trace. As a check of the method, the config was run on a copy
in which a step entering the slot sets the bit, a real fault, and the five
pieces that hold the bit all failed. The proof takes the pick alone at the
unit's own 512 contexts. kn_occ holds one pick and reaches it only through
its ports, and every input is free in the proof, so the unit is equivalent
when the pick is.

Survivors
---------

The outcome of every mutant that has survived its catching test:

====== ========== ==================================== ================================
Row    Unit       Fault                                Outcome and evidence
====== ========== ==================================== ================================
M003   kn_occ     The partial buffer is read for every Lane proved equivalent by eqy
                  counted line, not only for lines of  at 8 contexts
                  two-bucket steps                     (``dv/mutant_proofs/M003``)
M005   kn_host    30 zero bits instead of 2 fill the   Same netlist as the design
                  16-bit ``merge16`` argument          (``dv/mutant_proofs/M005``)
M008   kn_ret     ``live_reg`` resets to 1, so the     New test: the mid-traffic reset
                  setup and summary inputs are ready   phase of ``test-hostret-ret``
                  while reset is held
M018   kn_ctx     A zero narrower than ``fresh_reg``   Same netlist as the design
                  resets it                            (``dv/mutant_proofs/M018``)
M019   kn_ctx     The list banks are enabled only for  Caught by ``test-ctx-smem``
                  a read and a write at once, so       (count jobs never use the list)
                  never
M020   kn_ctx     The 12-mer return queue gets a       Caught by ``test-ctx-full``
                  negative width                       (see below)
M030   kn_rdec    ``base_second_reg`` resets to 1      Proved equivalent by eqy
                                                       (``dv/mutant_proofs/M030``)
M037   kn_loc     ``enable_reg`` of a walk bank resets New assertion in the walk bank
                  to 1, so the bank is ready to start  checker, caught by
                  a walk while in reset                ``test-walk-basic``
M038   kn_loc     A reverse seed is flagged as         New case in
                  crossing only when both its first    ``test-contig-random``
                  and its last base fall outside the
                  text
M047   kn_occ     ``slot_low_held_reg`` of the aged    Pick proved equivalent by eqy
                  slot resets to 1                     (``dv/mutant_proofs/M047``)
M050   kn_cluster Path 0's turn register is updated    New test ``test-creq-turn`` and
                  only without a bank read             the ``creq_turn_passes``
                                                       assertion
M059   kn_lib     A ready list reads its third place   New burst phase of the lists
                  ahead only once the second is empty  bench, ``test-lists-512x4``
M074   kn_ctx     ``list_write_reg`` resets to 1, so   New check: quiet cycles after
                  the list banks are written in reset  reset in ``test-ctx-reseed-mix``
                  and the unit reads busy after it
====== ========== ==================================== ================================

The reset phase of ``test-hostret-ret`` follows the rule that no port accepts
a transfer while the logic behind it is in reset. It holds reset for twelve
cycles in the middle of a batch while every input of the result writer offers
a transfer. From the second cycle of reset it checks that every ready output
is low, and so are the write and error valid outputs. It then offers an
allocation in the first cycle after reset and runs a batch to its completion.

M020 survives at four contexts, because the queue's range then still holds
128 bits and only status bits 7:6 are lost, which no status code uses. At 512
contexts the status and the top eight bits of s are lost, and the MEM_ERROR
reads of ``test-ctx-full`` show it.

On M019 the SMEM checks of ``test-ctx-smem`` report the wrong records and
summaries, and the test ends with its own failure line.

M037 changes nothing at the ports of kn_loc_walk, because the expander's
output buffer is empty for more than twenty cycles after reset, so no walk
can start while the bank's start port is wrongly ready. The walk bank's
checker now asserts that the start port is not ready from the second cycle
of reset on, as no port may accept a transfer while the logic behind it is
in reset, and ``test-walk-basic`` fails on the mutant through it.

M038 needs a reverse-strand position whose seed runs past the end of the
text (p + m > 2L), which only a damaged sample can give. The specification
flags such a seed BOUNDARY, and ``test-contig-random`` now offers such
positions and fails on the mutant.

Rows M002, M009, M011 and M012 left the table because their lines are gone
(the occurrence unit and the result writer were rewritten), and M040 to M044
were drawn in their place. M001's line left kn_occ when the unit took a
second request path, and M045 was drawn in its place (killed by
``test-occ-512``). The proof of M018 was run again on the split context unit
and passes (2,466 s). The proof of M003 was run again on the occurrence
unit with its second request path, which moved the faulted line but not the
partial-buffer join it reads, and passes (1,057 s); M005's passes too
(104 s).

With the two-wide locate path, the lines of M032 and M033 (the cache's single
line-return input and its direct-read count) and of M041 (the result writer's
epoch allocation block) are gone, so those rows left the table. The lines of
M010, M031 and M045 moved with their text into ``kn_ret_epoch.v``,
``kn_ocache_chain.v`` and a second copy in ``kn_occ.v``, and their rows name
the new place; the other moved rows follow their text, as the script does.
No row was drawn in their place, because the table still holds 37 rows.
The epoch table of the result writer was rewritten to keep its room rows
in RAMs, so M010's line is gone and its row left the table, which now holds
36 rows. The other rows of the result writer follow their text. Every unit's
``busy`` output now comes from a register, so M026's line in the send
stage of kn_rdec is gone and its row left the table, which now holds 35
rows; its waiver went with it. M045 follows its text to the reset branch of
the step state in ``kn_occ.v``. The survivors of the mutant run are M003,
M005, M018, M030 and M047, and each is settled as equivalent.

kn_occ's lane file changed with the two LF lanes, so M003 was proved again
on the RTL as released (``make mutant-proofs PROOF=M003``, the faulted line
now at 566 of ``kn_occ_lane.v``). eqy cut the unit into 14,951 partitions
and proved every one. The run was taken in three parts: the kernel stopped
the solver on the partial-buffer join of lane 1 when the shared machine ran
out of memory, and eqy's continue mode then ran that partition again
(3.5 GB, 20 minutes) and kept the others' results.

The five survivors were settled on the RTL of this release, each by a
check that ends on its own. The times were taken on a shared machine:

====== ================================== ========== ========
Row    Check                              Wall (s)   CPU (s)
====== ================================== ========== ========
M003   eqy on the lane at 8 contexts,     1,203      555
       3,672 partitions, all proved
M005   same netlist (968 cells)           1          1
M018   same netlist (1,340 cells)         32         10
M030   eqy on ``kn_rdec_fetch``           842        411
M047   eqy (PDR) on ``kn_occ_pick``,      662        921
       1,481 partitions, all proved
====== ================================== ========== ========

M018's eqy proof of the whole context unit ran out of its hour on this RTL,
and M005's had proved 989 of its 4,380 pieces after 15 minutes on the
loaded machine when it was stopped, so both now use the netlist check. In M018 the reset value of ``fresh_reg`` (``CTX_W + 1``
bits) becomes a zero of ``CTX_W - 1`` bits. An assignment widens a narrower
value with zeros, so the register still resets to all zeros, and the
elaborated netlists are the same as long as ``CTX_W`` is at least 2. In M005
the zero fill grows to 30 bits and the argument to 44 bits, and
``merge16`` keeps its low 16 bits, the same 2 zeros and 14 index bits as
before.

Rows of the changed units
-------------------------

Rows M046 to M059 were drawn from the files of the per-port read path and
the cache's shared fill slots. They were first run on this RTL with
``scripts/mutants.py run --unit <unit>`` in a clone, and now run with the
rest of the table in ``make mutants-ci``, which kills 43 of the 48 rows. M051, M052, M053 and
M058 are killed, and so are M021 and M022 of the 12-mer unit, whose lines
moved. M022 now names ``test-kmer-random``, because ``test-ctx-kmer-start``
passes with it on this RTL. M046, M048, M049 and M054 to M057 are killed as
well, and the old rows of the changed units (M031, M035, M040) still are.
M045's line, the reset of the old step state in ``kn_occ.v``, is gone, so
its row left the table, which now holds 48 rows. Three rows survived the
first run, and each is now settled:

- M047 (``kn_occ_pick``) resets the aged slot's "low place held" bit to 1.
  Reset also clears the slot's valid flag, and every cycle with the slot
  empty clears the held bits, so the faulted value is gone one cycle after
  reset, before a step can enter the slot. eqy proves the pick equivalent
  at its ports (``make mutant-proofs PROOF=M047``, above).
- M050 (``kn_cluster_req``) updates path 0's turn register only in cycles
  without a bank read. The register is then only ever written with 0, so
  path 0 keeps its turn for bank 0, bank 0's reads never wait, and side
  reads reach path 0 only in cycles without a bank read. The bound on a bank
  read's wait still holds, which is why no test failed before.
  ``test-creq-turn`` drives steady bank reads on both paths against side
  reads that always wait, and fails on this row in two ways: bank 0 takes
  every cycle it offers instead of half of them, and the request path
  checker's ``creq_turn_passes`` assertion (the turn passes to a waiting
  side read) fires. With that assertion every ``test-creq-*`` test also
  fails on the row. ``make mutants-ci UNIT=kn_cluster`` reports it killed.
- M059 (``kn_ready_lists``) asks for a list's third read-ahead place only
  once its second place is empty, so a list that has given one head holds
  two heads however long the RAM is idle. The library document now states
  that a quiet list fills all three places, and the lists bench's burst
  phase checks it: every list is topped up, gives one head and stays quiet
  for ``3 * LISTS + 4`` cycles, then takes a head every cycle. With the
  fault ``test-lists-512x4`` took 141 of the 192 held heads in the bursts'
  first three cycles, against all 192 without it, and fails. ``make
  mutants-ci UNIT=kn_lib`` reports it killed.

Rows M060 and M061 were drawn from ``kn_cluster_req.v`` after the side
reads were made to yield to waiting picks (``make mutants UNIT=kn_cluster
EXTRA=2 FILE=rtl/kn_cluster_req.v TEST=test-creq-full``). The draw takes
lines from the whole file, so neither row lies on a line of the change.
M060 also faults the same statement as M050, because the draw compares line
numbers and M050's line had moved. M061 drops the room term of a sample
read. ``scripts/mutants.py run --unit kn_cluster`` killed both with
``test-creq-full``, and M050 and M051 with their own tests.

Rows M062 to M070 were drawn from the files that re-seeding and the shared
slow port changed: three from ``kn_ctx_decide.v``, two from
``kn_ctx_prep.v`` and one from ``kn_ctx_payload.v`` with
``test-ctx-reseed-mix``, two from ``kn_rdec_check.v`` and one from
``kn_occ_pick.v`` (``make mutants UNIT=<unit> EXTRA=<n> FILE=<file>
TEST=<test>``). ``scripts/mutants.py run`` on the units kn_ctx, kn_rdec and
kn_occ killed M062, M063, M064, M066, M067, M068 and M070. M070 resets the
aged slot's valid flag to 1, the same fault as M046, whose line had moved
by two when the draw compared line numbers. M069 adds 2 instead of 0 to
the upper half of the result area's end, so an area that ends just inside
its window faults. It survived ``test-dmardec-reseed-directed``, which
posts no such area, and the row now names ``test-dmardec-directed``, whose
window cases fail on it. M065 survives and is waived (below). The wider
decoder queues moved the line of M030 up by two, to a text that stands
twice in the file, and the pick's new register moved M047's line down by
two in the same way, so both rows now name the new line numbers.

In the release run of release 1.1 (``.ci/run`` on a7f148e), ``make
mutants-ci`` killed 66 of the 72 rows. The survivors are M003, M005, M018,
M030 and M047, each settled as equivalent, and M065, which is waived. The
register file, M005's unit, gained the doorbell pulse after that run, and
M005 was settled again on this RTL (``make mutant-proofs PROOF=M005``: the
same netlist as the design, 968 cells, 1 s). The other survivors' modules
did not change after the run on 8d8f2d4, for which M018 was proved
again (``make mutant-proofs PROOF=M018``: the same netlist as the design,
1,466 cells, 6 s). On the first statement of release 1.1
(432fe76) the run killed 53 of 59, and eqy proved M030 in 78 s and M047
in 199 s on that RTL, which is the same for their units. M024
(``kn_dma``) survived one run on the commit before, because the decoder
bench's new random re-seed fields changed the stimulus of
``test-dmardec-directed``. The bench now draws those fields only in its
re-seed tests, and ``test-dmardec-directed`` kills M024 again.

Rows M071 to M079 were drawn after release 1.1 from the files of re-seeding
and of the shared slow port: one each from ``kn_ctx_prep.v``,
``kn_ctx_decide.v``, ``kn_ctx_payload.v`` and ``kn_ctx.v`` with
``test-ctx-reseed-mix``, one from ``kn_rdec_check.v`` with
``test-dmardec-reseed-directed``, three from ``kn_cluster_req.v`` with
``test-creq-full`` and one from ``kn_occ_pick.v`` with ``test-occ-512``.
M077 faults ``port_any`` exactly as M051 does, because M051's line had moved
down by twelve and the draw compares line numbers, so M079 was drawn from the
same file in its place and M077 stays as drawn. Only M072 and M073 lie on
lines that re-seeding added. None of the four rows of the request path and
the pick lies on a line of the slow-port sharing (the credit, the gate and
``picks_waiting``), because the draw takes lines from the whole file.

The first run of the new rows killed all but M074, each by a self-check, an
assertion or the cycle watchdog of its test: M071 by the watchdog of
``test-ctx-reseed-mix``, M072 and M073 by its record and summary checks, M075
by the handshake checker and the setup checks of the decoder bench, M076,
M077 and M079 by the request path checker's turn and wait assertions, and
M078 by the watchdog of ``test-occ-512``.

With the busy check in place, ``make mutants-ci UNIT=<unit>`` for kn_ctx,
kn_rdec, kn_cluster and kn_occ killed 33 of those units' 38 rows. The
survivors are M003, M018, M030 and M047, proved equivalent, and M065, which
is waived. The kn_ctx run came before the bench was made to stop at its 100th
error (below), and M015 to M017 and M064 were run again after that change and
are still killed.

M074 resets ``list_write_reg`` to 1. The list banks are then written in every
cycle of reset and in the first cycle after it, with whatever address and
entry stage 4 held, and ``busy`` is high for one cycle after reset. A read's
forward pass writes every list entry before its backward pass reads it, and
no list read reaches stage 2 in the first cycle after reset, so the written
entries are never read and the records and summaries are those of the design.
The busy pulse is wrong, though: ENGINE_IDLE must read 1 while no context is
busy, and the index registers take writes only then. ``test-ctx-reseed-mix``
now offers nothing for 16 cycles after reset and fails when the context unit
or the 12-mer unit reports busy in them. With the fault it fails at cycle 6.
The fault passes ``test-top-reseed-reset`` and ``test-top-reset-strict``, run
on a copy with the reference model's library built in it. Their first
accesses after reset are a read of ID and a write of IRQ_ENABLE, which
ENGINE_IDLE does not affect, so the top level has no case that sees the
pulse.

Each row's test took the CPU time below, as the test runner reports it for
the run in the row's copy. The nine rows add 58 s in all.

====== ================================== ========
Row    Test                               CPU (s)
====== ================================== ========
M071   ``test-ctx-reseed-mix``            19
M072   ``test-ctx-reseed-mix``            7
M073   ``test-ctx-reseed-mix``            15
M074   ``test-ctx-reseed-mix``            13
M075   ``test-dmardec-reseed-directed``   0
M076   ``test-creq-full``                 0
M077   ``test-creq-full``                 1
M078   ``test-occ-512``                   3
M079   ``test-creq-full``                 0
====== ================================== ========

A context unit that is badly broken makes the checkers fire in every cycle,
so a run that goes on to its watchdog writes a very large log. M064 wrote
22.9 GB over the 10 million cycles of ``test-ctx-reseed-mix``, and M015, M016
and M017 wrote 0.9, 4.0 and 1.3 GB over the 2 million cycles of
``test-ctx-count``. The context bench now stops a run at its own 100th error,
so M064 stops at cycle 190, with a log of 135 kB and 2 s of CPU time. M015 to
M017 fail on the checkers' assertions and the watchdog with fewer than 100
errors of the bench's own, so their logs are still that large.

Probes of the slow-port sharing
-------------------------------

Because no drawn row lay on the lines that share a slow port, we planted
seven faults there by hand. They are deliberate test bugs like the rows, each
applied to a copy of the RTL only. At first four of them passed every unit
test, so we added checks for them, and those four are now rows M080 to M083
of the table (operator ``hand``, status ``planted``), caught by
``test-creq-credit`` and ``test-occ-steps-slow``. The results below are from
the probes run again after the new checks went in, P2 and P3 on every
``test-creq-*`` test, P6 and P7 on every ``test-occ-*`` test, and the other
three on the new test of their unit only, so their cells keep the tests of
the first run beside it. The top-level run was not repeated.

==== ================================================ =================================
Name Fault                                            Result
==== ================================================ =================================
P1   A port's picks-waiting flag is not held until    Caught by ``test-creq-full``,
     the port opens (``wait_reg`` dropped)            ``test-creq-headroom`` and
                                                      ``test-creq-credit``
P2   The gate closes only once the credit is zero,    Caught by all eight
     one cycle after the last credit is spent (M080)  ``test-creq-*`` tests
P3   Every pick earns credit, also with no side read  Caught by seven of the eight
     waiting or offered (M081)                        ``test-creq-*`` tests, all but
                                                      ``-full``. In the first probe
                                                      run ``test-top-slow-port-locate``
                                                      failed too (picks took 48 of
                                                      249 places)
P4   A side read spends credit at zero, so the        Caught by ``test-creq-full`` and
     credit wraps                                     ``test-creq-credit``
P5   ``picks_waiting`` stays low                      Caught by ``test-occ-512``,
                                                      ``test-occ-4``,
                                                      ``test-occ-ports-random`` and
                                                      ``test-occ-steps-slow``
P6   The aged slot leaves ``picks_waiting`` (M082)    Caught by eight of the ten
                                                      ``test-occ-*`` tests, all but
                                                      ``-same-port`` and ``-lf-rate``
P7   Search-step heads leave ``picks_waiting``, so    Caught by the same eight, and
     only LF heads and the aged slot raise it (M083)  ``test-occ-steps-slow`` also
                                                      fails its bound in reads
==== ================================================ =================================

None of the four is equivalent to the design. P6 and P7 let side reads fill
a port while a lookup waits for it unseen, which can break the bound of the
interface specification ("Held DRAM port") that the port opens to waiting
lookups within 27 of its reads. With P7 a search step that waits for the
port raises the flag only once it ages into the slot, 32 to 40 cycles later.
In ``test-occ-steps-slow``, at a read every two cycles, the port then stayed
closed for 35 or 36 of its reads at each of the seeds 60 to 66, where the
design never passed 16. With P6 the slot goes unseen only when the port
closes again in the cycle after the slot took a step, and no head needs the
port. The slot then waits until another lookup for the port reaches a head.
Only one stimulus, of an early draft of the bench, showed a wait past the
bound (159 reads). At seeds 60 to 66 of the committed bench the longest
wait stays at 16 reads, and the test fails on the flag alone.

P2 and P3 break the credit rule that the architecture document gives for
the request path. With P2 a side read can enter a port where picks wait,
with no credit left, in the cycle after the last credit is spent. In
``test-creq-credit`` 83 side reads did so, but the picks still waited at
most 23 reads of the port (24 on the design), so no run showed the bound of
27 broken. With P3 picks that took a port with no side read about earn
credit, so a later burst of side reads passes waiting picks. The cap of 12
keeps the bounds, but the picks lose their share of the port, as
``test-top-slow-port-locate`` shows.

The new checks are these:

- The occurrence unit's checker asserts ``occ_picks_waiting_exact``, that a
  port's flag is set exactly when a step head, by the ports its lines fold
  to, an LF head or the aged slot needed the port in the cycle before while
  it was closed. The checker follows the aged slot's places on its own from
  the head it loaded. Before, only LF heads were asserted.
- ``tb_creq`` holds a reference of the credit rule that runs in every
  ``test-creq-*`` test. It follows each port's credit, held picks and gate
  from the ports and the side reads that enter, and fails when the request
  path's credit or gate differs, or when a side read enters a gated port and
  leaves it closed. ``test-creq-credit`` gives one slow port turns of picks
  alone, both kinds, side reads alone, and side reads offered only while the
  port is open, so that credit passes its cap. It requires each case of the
  rule to be reached.
- ``test-occ-steps-slow`` runs search steps alone, no LF step, against a
  slow port whose side reads always wait. The bench shares the port by the
  request path's rule, driven by the unit's ``picks_waiting``, and fails when
  the port stays closed for more than 27 of its reads while a lookup for it
  waits. P5, P6 and P7 fail it through the checker, and P7 through the
  bound as well.

Each probe reports its first error in these words:

==== ===================== ==========================================================
Name Test                  First error
==== ===================== ==========================================================
P1   test-creq-credit      port 3: gate 0 with credit 0 and picks waiting, the rule
                           gives 1
P2   test-creq-credit      port 3: gate 0 with credit 0 and picks waiting, the rule
                           gives 1
P3   test-creq-credit      port 3: credit 3, the rule gives 0
P4   test-creq-credit      port 3: credit 15, the rule gives 0
P5   test-occ-steps-slow   picks waiting 0 on port 1 after the aged slot, LF heads and
                           step heads waited for it closed: 001
P6   test-occ-steps-slow   picks waiting 0 on port 1 after the aged slot, LF heads and
                           step heads waited for it closed: 100
P7   test-occ-steps-slow   the same as P5, then "slow port 1 stays closed after 28 of
                           its reads while lookups wait"
==== ===================== ==========================================================

Running rows
------------

Each copy's make runs with its own build folder and without the caller's
make variables, so ``make mutants-ci`` may be called with ``BUILD=``, and a
row's test may be a top-level test, for which the copy builds its own
reference-model library (``test-top-reseed-desc`` passed this way in a
copy). Only the first and last megabyte of each test log is
kept, because a checker that fires every cycle until the watchdog writes
gigabytes (M015 to M017 write 0.9 to 4.0 GB). The draw compares line numbers,
not text, so a moved line can be drawn again (M060, M070 and M077).

Waivers
-------

M065 is waived. It turns the test that picks the list entry a stage 1
event reads (phase PHASE_BACK and a step return) from an AND into an OR,
so the entry index is one lower for other events in PHASE_BACK and for step
returns in other phases. The list is read only in PHASE_BACK_NEXT and on a
step return in PHASE_BACK. A context enters PHASE_BACK_NEXT only by its own
retry event, and it has one event in flight, so a step return never meets
PHASE_BACK_NEXT, and the faulted index is never read. No test can tell the
two apart. An equivalence proof would have to cover the context pipeline's
reachable states, which eqy's combinational partitions of the unit do not,
so none was made. The one earlier waiver was for M026, whose line is gone.

The context bench now checks that premise in every test. A step return that
reads its list at stage 1 must find its context in PHASE_BACK, or the test
fails, and each test prints how many list reads it saw by step returns and by
other events. Over the 21 ``test-ctx-*`` tests the premise held on 7,141,937
list reads by step returns (the count tests read no list). This is evidence
from simulation and not a proof, so the waiver stays. A property proof of the
unit would need invariants, written by hand, that tie the phase in every
context's stored state to the events in flight in the pipeline, the event
queues and the request queues, under an environment that returns each request
exactly once. It was not attempted.

