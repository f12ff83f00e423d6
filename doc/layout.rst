Layout
======

Each unit is placed and routed on its own, from the netlist that synthesis
writes, by the stock OpenROAD flow scripts on ASAP7 with the router named in
``tools/`` in place of ``openroad``. One configuration (``flow/config.mk``)
and one constraint file (``flow/kn_layout.sdc``) serve every unit, and
``flow/units.mk`` lists the units with the few settings that differ between
them. A unit of up to 40,000 cells is laid out whole. A larger one is laid out
at a reduced size of the same RTL, set by its parameters, or as its
sub-units.

A unit passes when every net is routed, the router leaves no DRC violation,
and no setup or hold slack is negative at either corner, and when the
equivalence checker proves the routed netlist equal to the RTL at the same
parameters.

Running it
----------

``make pnr`` runs every unit of ``flow/units.mk`` in turn and fails if any of
them fails. ``make pnr UNIT=kn_dma`` runs one. Each unit goes through four
steps, and each writes into ``build/pnr/<unit>/``:

=========================  ==================================================
Target                     Step
=========================  ==================================================
``pnr-synth``              Synthesis at the unit's parameters, keeping the
                           inner stages that guide the equivalence check
``pnr-layout``             The flow from floorplan to the final report
                           (``flow/``, log in ``flow.log``)
``pnr-check``              ``scripts/check_pnr.sh`` reads the reports and
                           writes ``summary.txt``
``pnr-equiv``              The equivalence check of ``6_final.v`` against the
                           RTL
=========================  ==================================================

``pnr-check`` and ``pnr-equiv`` can be rerun alone on an earlier layout.
``NUM_CORES`` sets the threads of the flow (3 by default). ``make pnr`` is
not part of CI, because the units together take about an hour on a shared
machine.

Constraints
-----------

The layout runs at the synthesis clock of 2,083 ps (480 MHz) with a delay on
every port but the clock. The reset is timed here, unlike in synthesis,
because the flow builds its buffer tree.

===================  =======  =======
Port delay           Maximum  Minimum
===================  =======  =======
Inputs, reset too    625 ps   40 ps
Outputs              625 ps   20 ps
===================  =======  =======

The two corners are WC (SS cells, 0.63 V, 100 C) and BC (FF cells, 0.77 V,
25 C). Setup and hold are both checked at both corners. Hold is repaired with
a margin of 20 ps. There are no timing exceptions.

Floorplan
---------

The core is sized from the netlist's area at 45 % utilization. Pins sit on
M4 and M6 along the left and right edges and on M5 and M7 along the top and
bottom. Several units have thousands of port bits (kn_host has 6,151), far
more than their logic needs room for, so ``flow/units.mk`` gives them a lower
utilization that leaves about three pins to a micron of die edge. Their logic
sits in the middle of a mostly empty die.

RAMs behind the wrappers are the platform's fakeram and fakeregfile macros,
placed by the flow with a halo of 5 um. The two-port wrapper never uses the
platform's 128x64 fakeregfile. The router could not reach that macro's signal
pins without spacing violations against the macro's own M4 power pins. In the
first layouts of kn_mport, kn_loc_contig and kn_ctx, almost every router
violation (2,576 of 2,614 in kn_ctx) lay at the pin edge of one of these
macros, with a halo of 2 um and of 5 um. The 64x64 and 32x46 tiles route clean.

Checks
------

``scripts/check_pnr.sh`` fails when a report or a section of one is missing,
cut short or holds a value it cannot read. It reads:

- the per-corner slack report that ``flow/report_corners.tcl`` writes after
  extraction (worst slack and total negative slack, setup and hold, at WC and
  BC, and the count of signal nets without wires), and
- the router's log (the last violation count, and that detailed routing
  finished) and its DRC report.

The equivalence check compares registers free, as synthesis merges and
renames them, and asks that every power-up of the netlist act as a power-up
of the RTL. RAM macros are compared at their pins. Only a proof counts: a run
that ends without an answer fails.

Results
-------

The figures below are from ``make pnr UNIT=<unit>``, one unit at a time, on
the current RTL. Slack
is the routed worst slack after extraction, in picoseconds, and every total
negative slack was zero. Every signal net was routed, and every routed netlist
was proved equal to its RTL.

=================  ==========================  ======  ======  ======  =====  =====  ===
Unit               Size                        Cells   Setup   Setup   Hold   Hold   DRC
                                                       WC      BC      WC     BC
=================  ==========================  ======  ======  ======  =====  =====  ===
kn_err             Full                         1,258     748     794     32     27    0
kn_count_sum       Full                           411     987    1229     34     30    0
kn_kmer            Full                         2,960     102     800     47     35    0
kn_mport           Full                        13,202     418     627     56     16    0
kn_dma             Full                        23,454      32     545     75     34    0
kn_host            Full                        25,285     222     547     95     44    0
kn_rdec_check      Sub-unit of kn_rdec          5,960     732     786     69     40    0
kn_rdec_send       Sub-unit of kn_rdec         13,606     635     791     35     24    0
kn_rdec_fetch      Sub-unit of kn_rdec         25,167     374     679     56     33    0
kn_loc_contig      CONTIGS=1024 DEPTH=8        36,173     588     711     46     18    0
kn_ctx             CONTEXTS=128 LIST_DEPTH=16  40,516     217     558     42     15    0
kn_ret_epoch       Sub-unit of kn_ret          27,811     171     513     72     33    0
kn_ret_cpl         Sub-unit of kn_ret          25,766      66     472     42     26    0
kn_ret_loc         Sub-unit of kn_ret          10,024     779    1160     60     31    0
kn_ret_out         Sub-unit of kn_ret          29,568     911    1218     73     33    0
kn_ret_pos         Sub-unit of kn_ret           3,487     317     795     55     28    0
kn_ret_report      Sub-unit of kn_ret             846     855    1163     33     32    0
=================  ==========================  ======  ======  ======  =====  =====  ===

Cells are the synthesized netlist's, before the flow adds buffers, clock tree
and hold cells. kn_rdec (46k cells) is laid out as its three sub-units, which
leaves out the roughly 1,300 cells of ``kn_rdec.v`` that join them.
kn_loc_contig and kn_ctx are laid out at reduced sizes. At ``CONTEXTS=128``
kn_ctx still holds every RAM as a macro, while at 64 contexts its RAMs fall
under 4,096 bits and become registers, which makes it larger.

kn_ret (131,114 cells) is laid out as its sub-units at full size.
kn_ret_pos registers its record base write before the RAM, because at its
first attempt the input ports that drove the RAM pins missed hold by 31 ps
and hold repair stopped at its buffer limit. kn_ret_place (36,223 cells,
with kn_ret_room) missed hold in both attempts and is not counted as laid
out. Its 3,539 port bits asked for a wide die, and its clock tree was about
450 ps deep there, so the inputs that load the input slots and the RAM
pins directly missed hold, and hold repair stopped at its buffer limit. At
15 % utilization 7,307 endpoints missed hold (worst -177 ps at WC). The
better attempt, at 25 %, routed every net with no DRC violation and met
setup by 90 ps at WC and 639 ps at BC, but missed hold by 152 ps at WC and
103 ps at BC with 6,880 endpoints to fix. Registers between those inputs
and the slots, as in kn_ret_pos, or a smaller die should clear it.

The thinnest margin is kn_dma's 32 ps at WC. No path failed, so no RTL was
changed for timing.

Synthesis of the whole design
-----------------------------

``make synth`` still synthesizes and times kn_top at full size (1,693,511
cells, 428,940 of them registers). On the current RTL the layout
estimate misses by 48 ps (-48.2 ps), on kn_cluster's ``m_walk_valid`` output
from the walk engine's output register, and the netlist's own worst slack
with ideal wires and no buffering is -1,777.7 ps. The next worst estimate
paths meet by 11 to 25 ps, among them the list-bank RAM reads of kn_ctx into
its prepare stage.

Not laid out
------------

These were not laid out in this round:

- kn_occ (47k cells), kn_loc_walk (56k), kn_ocache (87k) and kn_cluster
  (305k). Their RTL was being changed while these layouts ran. Each needs a
  reduced size or its sub-units, as above.
- kn_ret_place, which missed hold (above), and the glue of ``kn_ret.v``
  (setup stages, write response registers and the busy flag) that joins the
  sub-units of kn_ret. The glue's cell count was not measured, since the
  sub-units synthesized alone add up to more than the whole unit.
- kn_top (1.6M cells, and 1.1M at the smallest sizes of the top-level tests)
  is laid out only unit by unit. The logic of ``kn_top.v`` itself, between
  the units, is not laid out.

Netlist tests
-------------

``make netlist`` synthesizes kn_top at the sizes of the small top-level tests
(``CONTEXTS=4``, ``PORT_IDS=8``, ``MSHRS=2``, ``EPOCHS=8``, ``WALKS=4``) and
runs one count job on its netlist with the platform's cell models and our
simulation models of the RAM macros. The netlist has 1,146,127 cells, most of
them in the parts whose sizes stay at full scale (caches, contig table and
result paths).

The testbench (``dv/netlist/tb_netlist.v``) is plain Verilog, so that the
same test runs in the simulator (``test-netlist-count``) and in Icarus
Verilog (``test-netlist-count-icarus``). It plays the register host, the host
memory and the four DRAM ports, the last with a fixed latency of 24 cycles.
The index, the reads and the expected results are written into
``dv/tests/cases/netlist_count.vh`` by ``dv/netlist/gen_count_job.c`` from the
reference model (``make netlist-case``). The job has eight reads on a genome
of 2,000 bases: forward and reverse-complement matches, a read of exactly 12
bases and one of 7, a read with an N, a lowercase read and a random read that
does not occur.

The netlist starts from X and is held in reset for eight cycles. From the
end of reset on, every control output (every VALID and READY, and ``irq``)
must be known at every clock edge. The test then checks the ID register, the
completion interrupt, ``CPL_PROD``, the completion record and all eight
summary entries against the model.

===============================  ==============================================
Test                             Result
===============================  ==============================================
``test-netlist-count``           Passed in 51 s. No control output was unknown
                                 after reset, and the completion interrupt
                                 came at cycle 2,648, as in the RTL.
``test-netlist-count-icarus``    Did not finish within its limit of 50
                                 minutes, of which compiling the netlist took
                                 7. A run of the same build without the
                                 limit passed after 58 minutes (completion
                                 at cycle 2,610). Both were on the netlist
                                 from before the RAM wrapper change.
===============================  ==============================================

Neither test is part of ``make test``, because the synthesis of the netlist
alone takes over three minutes. ``test-netlist-count-icarus`` is listed as a
known failure.
