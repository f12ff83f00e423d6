Layout
======

Each unit is placed and routed on its own, from the netlist that synthesis
writes, by the stock OpenROAD flow scripts on ASAP7 with the router named in
``tools/`` in place of ``openroad``. One configuration (``flow/config.mk``)
and one set of constraints (``flow/kn_layout.sdc`` with ``syn/kn.sdc``) serve every unit, and
``flow/units.mk`` lists the units with the few settings that differ between
them. A unit of up to 40,000 cells is laid out whole. A larger one is laid out
at a reduced size of the same RTL, set by its parameters, or as its
sub-units.

A unit passes when every net is routed, the router leaves no DRC violation,
no setup or hold slack is negative at either corner, and the clock reaches
the register that its ports are timed from within 25 ps of the unit's
figure at both corners, and when the equivalence checker proves the routed
netlist equal to the RTL at the same parameters.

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
``NUM_CORES`` sets the threads of each unit's flow (3 by default), and
``PNR_JOBS`` how many units run at a time (1 by default). ``make pnr`` is not
part of CI, because the units together take about a quarter of an hour on
eight cores (``PNR_JOBS=3 NUM_CORES=2``), and the flow's stage databases of
one run take about 35 GB.

Constraints
-----------

The engine has one clock tree, built at the top and balanced over the
registers of every unit, so the register driving a port of a unit and the
register it reaches in the next unit see the same clock edge. A unit laid out
alone therefore times its ports from its own registers' clock, and the budgets
of the two sides of every boundary add up to one period.

Both the layout (``flow/kn_layout.sdc``) and ``make synth UNIT=<unit>`` read
the budgets from ``syn/kn.sdc``, which takes the numbers from
``syn/kn_budget.sdc``. The period is 2,083 ps (480 MHz). Of it, a
unit may spend 40 % after its last register before an output, the wire
between two units takes 10 %, and a unit may spend 50 % from an input to its
first register. A path from a register in one unit to a register in the next
thus gets exactly 833.2 + 208.3 + 1,041.5 = 2,083 ps. For the minimum delays,
every output holds its value until at least 40 ps after the edge, and every
input counts on 15 ps, which leaves 25 ps for the skew between two units'
trees.

=========  =================  =============  ========================
Port       Maximum delay      Minimum delay  Unit's own time
=========  =================  =============  ========================
Inputs     1,041.5 ps (50 %)  15 ps          1,041.5 ps to a register
``rst_n``  416.6 ps (20 %)    15 ps          416.6 ps to an output
Outputs    1,249.8 ps (60 %)  -40 ps         833.2 ps from a register
=========  =================  =============  ========================

The input delay is the driver's 40 % plus the wire, and the output delay is
the wire plus the receiver's 50 %.

The reset comes from a reset register next to the engine and reaches the
engine's ``rst_n`` pin within 10 % of the period (208.3 ps). It passes
through gates to the VALID and READY outputs, so that they are low in the
cycle in which it falls, and those outputs keep the usual output delay. The
top spreads the reset to the units within the wire's 10 %, so it reaches a
unit's pin at 20 %. A unit thus has 20 % of the period (416.6 ps) from its
``rst_n`` pin to a gated output, and the engine 30 % (624.9 ps) from its
own. Synthesis has no buffer tree for the reset, so it does not time
``rst_n`` into registers, but it times it to the outputs: ``make synth`` of
the whole design times ``rst_n`` to the engine's VALID and READY outputs. In
layout ``rst_n`` is an input like the others, the flow builds its buffer
tree, and every unit layout times it to the unit's own outputs as well as
into its registers.

Every clock carries an uncertainty of 20 ps for setup and 10 ps for hold.
Clock jitter, which no layout of a unit sees, is about 1 % of the period from
edge to edge, and the setup figure stands for it. Hold is checked on one
edge, where jitter cancels, so its figure stands instead for the variation
between the launching and capturing branches of the tree that one corner's
cells do not show. The router's timer takes the setup uncertainty off the
port-to-port limits below as well.

Every output is loaded with 10 fF, for up to 50 um of wire to the first
repeater that the top level places (about 0.17 fF/um on M4 to M7) and that
repeater's input. Every data input, ``rst_n`` included, is driven by such a
repeater, taken as the PDK's two-fold buffer (``BUFx2_ASAP7_75t_R``, pin
``Y``). The driving cell names no library, and the router's timer then takes
the buffer of each corner's own library.

In layout the port delays count from the clock's arrival at one register of
the unit, the port reference register. It is the first flip-flop of the
netlist by instance name, and ``-reference_pin`` names its clock pin. After
clock tree synthesis that arrival follows the unit's own tree, at each
corner separately. We do not use a virtual clock with the insertion delay as
its source latency, because OpenSTA's ``set_clock_latency`` takes no corner.
Such a clock carries one early and one late latency for both corners, and
with the BC tree as early and the WC tree as late value, every input would
have to be held at WC, and every output at BC, for the whole difference
between the two trees. In ``make pnr`` that is about 33 ps in kn_err,
whose latest register gets the clock at 74.1 ps at WC and 41.1 ps at BC, and
about 145 ps in kn_host, at 378.7 ps and 233.7 ps.
Before the tree the clock is ideal, and ports and registers both see it at
zero. Synthesis times the ports from a virtual clock of the same period,
which it counts from the edge at the registers, as the layout does.

The top-level tree must therefore deliver the clock to each unit's reference
register at the time that the unit's ports were timed from. That arrival,
the timer's late arrival of the rising edge at each corner, is the unit's
figure in ``flow/units.mk`` (``PNR_INSERTION_WC_<unit>`` and
``PNR_INSERTION_BC_<unit>``), and the top-level tree is built to it. Note
that it is not the unit's latest register. The reference register can lie
anywhere within the spread of its unit's tree, which in a deep tree is far
wider than the 25 ps that the budgets leave between two neighbours, and a
top-level tree that lined up the units' latest registers would leave their
reference edges that spread apart. A layout whose reference arrival is more
than 25 ps away from either figure fails its check. The figures are read
from a routed layout of each unit under these constraints (the check prints
the routed value), and since the constraints do not depend on them, no
second run is needed to set them.

Paths from an input straight to an output cross two boundaries within one
cycle, so they cannot fit the shares above. Each gets its own
``set_max_delay`` (``syn/kn_paths.sdc``) with both port delays and a share of
its own, 20 % of the period (a maximum delay of 2,707.9 ps) for one or two
gates, and 35 % (3,020.4 ps) for a table read. At these ports the units at
the far ends must leave that share and the second wire out of their own
time.

In layout the start of such a path holds the clock's arrival at the
reference register, while the router's timer adds no clock at the end of a
maximum delay. Once the tree is built, ``flow/cts_paths.tcl`` (the flow's
hook after clock tree synthesis) therefore sets these maximum delays again
with the latest arrival at the reference register at WC added. A maximum
delay takes no corner, so BC, whose arrival is earlier, gets the same limit.

The synthesized netlist of each unit shows these paths, and the list below
has all of them:

==================  ====================================  =================================  =====  =====================================================
Unit                From                                  To                                 Share  Reason
==================  ====================================  =================================  =====  =====================================================
kn_err              ``ring_abort_req``                    ``ring_stop``                      20 %   An abort request stops the ring's fetch at once
kn_dma              ``m_axi_host_arready``,               ``s_rd_ready``                     20 %   The read grant passes AR acceptance back
                    ``s_rd_valid``
kn_mport            ``s_req_valid``                       ``s_req_ready``                    20 %   Round-robin grant over the same cycle's requests
kn_ctx              ``s_kret_ctx``                        ``s_kret_ready``                   20 %   A 12-mer return goes to its context's list bank
kn_cluster_req      ``s_cache_valid``                     ``s_cache_ready``                  20 %   A side read takes a bank's path when it is idle
kn_cluster_req      ``rsv_count``                         ``s_cache_ready``                  35 %   A side read needs a place that picks leave free
kn_loc_walk_sample  ``s_req_valid``                       ``s_req_ready``                    20 %   Round-robin grant over the same cycle's requests
kn_occ_step         ``primary``                           ``table_primary0``,                35 %   Each position is compared with PRIMARY
                                                          ``table_primary1``
kn_occ_pick         List heads, ``port_open``,            ``step_take``, ``step_move``,      35 %   The bank picks take list heads when offered
                    ``m_lk_ready``                        ``step_move_to``, ``lf_take``
kn_rdec             ``s_rdata_last``                      ``s_rdata_ready``                  20 %   A length beat needs room for its burst too
kn_rdec_check       ``m_ep_ready``                        ``fault_valid``                    20 %   A faulty batch is reported once its epoch setup is taken
kn_rdec_fetch       ``s_rdata_*``                         ``m_beat_*``                       20 %   Read data beats pass to the sender unregistered
kn_rdec_fetch       ``m_beat_ready``, ``s_rdata_last``    ``s_rdata_ready``                  20 %   As above, with room for the burst
kn_rdec_send        ``s_beat_last``                       ``s_beat_ready``                   20 %   A last beat needs room for its metadata too
kn_ret_epoch        ``ack_data``, ``ack_epoch``,          ``ack_first_error``,               35 %   Epoch table reads for the completion unit
                    ``ack_error``                         ``ack_ring``, ``count_epoch``,
                                                          ``count_valid``
kn_ret_epoch        ``place_epoch``, ``pos_epoch``        ``place_ring``, ``pos_ring``       35 %   Epoch table reads for placement and positions
kn_ret_epoch        ``ring_drop``                         ``epoch_drop``                     35 %   A dropped ring drops its epochs' writes at once
kn_ret_cpl          ``ack_valid``, ``ack_epoch``          ``ack_completion``, ``ack_data``   35 %   Acknowledgements read the completion state
kn_ret_cpl          ``live``, ``s_alloc_valid``,          ``alloc_fire``, ``s_alloc_ready``  35 %   Allocation takes a ring's credit when offered
                    ``s_alloc_ring``
kn_ret_place        ``epoch_ring``                        ``m_loc_work``                     35 %   Locate work carries its epoch's ring
kn_ret_pos          ``live``                              ``s_pos_ready``                    20 %   Records wait until the epoch table is live
kn_ret              ``s_alloc_ring``                      ``s_alloc_ready``                  35 %   Allocation takes a ring's credit when offered
==================  ====================================  =================================  =====  =====================================================

kn_cluster, kn_count_sum, kn_kmer, kn_host, kn_loc_contig, kn_ocache_bank,
kn_occ_lf, kn_occ_lane, kn_loc_walk_expand, kn_loc_walk_bank, kn_ret_out,
kn_ret_loc and kn_ret_report have none. Most of the list lies between
sub-units of kn_rdec and kn_ret, whose whole layouts hold those paths inside.
Note that no unit's own layout checks that its neighbours leave the extra
time at these ports. Only ``make synth`` of the whole design times those
paths end to end.

The two corners are WC (SS cells, 0.63 V, 100 C) and BC (FF cells, 0.77 V,
25 C). Setup and hold are both checked at both corners. Hold is repaired with
a margin of 20 ps.

Floorplan
---------

The core is sized from the netlist's area at 45 % utilization. Pins sit on
M4 and M6 along the left and right edges and on M5 and M7 along the top and
bottom. Several units have thousands of port bits (kn_host has 6,167), far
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

- the per-corner report that ``flow/report_corners.tcl`` writes after
  extraction: worst slack and total negative slack, setup and hold, at WC and
  BC, the insertion delay of the clock tree at each corner (earliest and
  latest register), the port reference pin and the clock's arrival there at
  each corner, the number of hold buffers the flow added, and the count of
  signal nets without wires, and
- the router's log (the last violation count, and that detailed routing
  finished) and its DRC report.

The report takes the reference pin from the constraints that the final
stage has loaded, so it names the pin that the ports were timed from, and
reads the late arrival of the rising clock edge there from the timer at each
corner separately (OpenSTA's ``report_arrival -scene``). For kn_err
(``make pnr UNIT=kn_err``) it reads::

  corner WC reference_arrival 72.57 pin abort_req_reg[0]$_SDFF_PP0_/CLK
  corner BC reference_arrival 39.68 pin abort_req_reg[0]$_SDFF_PP0_/CLK

The check fails the unit when the reference arrival at either corner is more
than 25 ps away from the unit's figure in ``flow/units.mk``, when the unit
has no figure, or when either corner's arrival is missing or unreadable. It
writes the reference pin and both arrivals to ``summary.txt``, beside the
earliest and latest insertion delays, which show the spread of the tree and
are not checked.

The equivalence check compares registers free, as synthesis merges and
renames them, and asks that every power-up of the netlist act as a power-up
of the RTL. RAM macros are compared at their pins. Only a proof counts: a run
that ends without an answer fails.

Results
-------

The figures below are from one call of ``make pnr PNR_JOBS=3 NUM_CORES=2``
over the 27 units of ``flow/units.mk`` on the release commit a7f148e. It
took 14 min 12 s of wall time and 4,043 CPU-seconds and peaked at 6.0 GB, on
the eight-core machine with nothing else running but a one-second mutant
check at its start. The stage databases took 35 GB. Layouts of kn_dma and
kn_host on an earlier commit whose RTL differs from this one only in a
comment gave the same rows, and their clock figures were measured from
those.

Every unit passed. Slack is the routed worst slack after extraction, in
picoseconds, and the total negative slack of every unit was zero. The tree
columns give the clock's arrival at the port reference register (the late
arrival of the rising edge) at WC and BC, which rounds to the unit's figure
in ``flow/units.mk``. The hold buffers are those that the flow added. Every
signal net was routed, the router left no DRC violation, and every routed
netlist was proved equal to its RTL. ``scripts/pnr_table.py`` prints the
table from the reports of the run.

==================  ===================================================  =======  =====  =====  ====  ====  ====  ====  =======
Unit                Size                                                 Cells    Setup  Setup  Hold  Hold  Tree  Tree  Hold
                                                                                  WC     BC     WC    BC    WC    BC    buffers
==================  ===================================================  =======  =====  =====  ====  ====  ====  ====  =======
kn_err              Full                                                   1,200    251    363    41    19    73    40      113
kn_count_sum        Full                                                     414    621    724    42    20    68    36       44
kn_kmer             Full                                                  25,141    359    615    37    18   233   131      436
kn_mport            Full                                                  13,289    176    288    27    17   199   118    1,608
kn_dma              Full                                                  25,334    183    291    40    17   293   175    1,745
kn_host             Full                                                  25,248    153    277    41    13   371   224      899
kn_loc_contig       CONTIGS=1024 DEPTH=8                                  36,269    209    298    28    14   197   118    2,098
kn_ctx              CONTEXTS=128 LIST_DEPTH=16                            43,920    230    537    33    12   477   276    3,833
kn_rdec             Full                                                  37,023    190    507    46    20   380   216    2,033
kn_occ_step         Full                                                  27,639    104    488    46    20   176   106      201
kn_occ_lf           Full                                                  36,595    199    617    43    20   189   112      787
kn_occ_pick         Full                                                   3,840     58    464    42    20    91    50      123
kn_occ_lane         Full                                                  14,894    214    627    31    15   407   227    1,529
kn_cluster_req      Full                                                  18,245    170    352    39    18   138    87    1,119
kn_ocache_bank      LINES=512                                             48,174    180    494    42    18   250   145      964
kn_loc_walk_expand  Full                                                  10,731    558    712    44    17   149    86    3,477
kn_loc_walk_sample  Full                                                  50,307    552    699    45    18   215   130    2,061
kn_loc_walk_bank    Full                                                  14,594    217    592    32    16   318   177      696
kn_ret_epoch        Full                                                  27,429    219    540    39    20   161    97      369
kn_ret_place        Full                                                  36,401    160    495    34    15   400   222    3,492
kn_ret_cpl          Full                                                  26,092     60    456    57    22   298   166      771
kn_ret_out          Full                                                  29,631    351    686    35    16   196   116      886
kn_ret_loc          Full                                                   9,999    548    689    39    20   142    85      622
kn_ret_pos          Full                                                   3,495    166    406    37    19   157    88      743
kn_ret_report       Full                                                     866    581    722    36    19    64    34       28
kn_ret              CLUSTERS=1 CONTEXTS=4 EPOCHS=8                        68,760     70    560    32    14   256   151    1,633
kn_cluster          CONTEXTS=16 LIST_DEPTH=16 LINES=64 MSHRS=8 WALKS=16  334,982    231    543    12    15   528   320    7,395
==================  ===================================================  =======  =====  =====  ====  ====  ====  ====  =======

Cells are the synthesized netlist's, before the flow adds buffers, clock tree
and hold cells. The least setup slack at WC is 58 ps in kn_occ_pick,
followed by 60 ps in kn_ret_cpl and 70 ps in kn_ret. The least hold slack is
12 ps, in kn_cluster at WC and in kn_ctx at BC.

The reference register lies within the spread of its unit's tree, which
``summary.txt`` gives as the insertion delay to the earliest and the latest
register. At WC, for example, kn_ret_place's tree reaches its registers
between 132 ps and 423 ps and its reference register at 400 ps, kn_ctx's
between 203 ps and 499 ps with the reference at 477 ps, and kn_cluster's
between 291 ps and 548 ps with the reference at 528 ps.

Hold buffers are needed where an input reaches a register whose clock comes
later than the reference register's, since the input holds for only 15 ps
after that one. The router's timer also takes the early arrival at the
reference register against the late arrival at the capturing register,
about a tenth of the tree, which the top-level tree would cancel on its
common part.

Synthesis of each unit in the same run (the ``pnr-synth`` step, with
``layout_estimate_slack_ps`` in ``build/pnr/<unit>/synth/report.txt``) estimates a negative slack for two
units. The estimate is not a gate for layout, and the routed layouts of
both meet setup:

=========  ========  ==========================================  ========
Unit       Estimate  Path                                        Routed
           (ps)                                                  setup WC
                                                                 (ps)
=========  ========  ==========================================  ========
kn_mport   -12.3     ``s_req_valid`` to ``s_req_ready``          176
kn_ret     -3.6      ``cpl_cons`` to a credit register, at the   70
                     netlist test's sizes
=========  ========  ==========================================  ========

kn_occ is laid out as its four sub-units, kn_occ_step, kn_occ_lf,
kn_occ_pick and kn_occ_lane, each at full size. kn_occ_lane contains
kn_occ_update and holds 44 register-file macros, which need about
20,000 um2 of core with their halos, so it is laid out at 15 % utilization.
kn_occ_pick has its own input-to-output limits (see Constraints).

kn_rdec is laid out whole at full size, with its three sub-units and the
logic of ``kn_rdec.v`` that joins them. kn_ret is laid out whole at the
netlist test's sizes, where it has 68,760 cells, so that the logic of
``kn_ret.v`` (setup stages, write response registers and the busy flag) is
inside a layout. Its seven sub-units are also laid out alone at full size,
where together they come to about 134,000 cells.

kn_loc_contig and kn_ctx are laid out at reduced sizes. At ``CONTEXTS=128``
kn_ctx still holds every RAM as a macro, while at 64 contexts its RAMs fall
under 4,096 bits and become registers, which makes it larger.

kn_loc_walk is laid out as its three sub-units at full size. Each cluster
has one expander (kn_loc_walk_expand), one sample reader
(kn_loc_walk_sample) and two banks (kn_loc_walk_bank).

kn_ocache is laid out as its bank, which contains the MSHRs and the target
chains, at 512 lines, where its tag and data arrays are still macros. Only
bank 0 is laid out, because bank 1 differs from it only in a constant bit of
each line and MSHR number it sends.

kn_cluster is laid out whole at the reduced size that ``flow/units.mk``
gives (``CONTEXTS=16 LIST_DEPTH=16 LINES=64 MSHRS=8 WALKS=16``). The walk
count cannot exceed the context count, so 16 contexts also means 16 walks.
Its flow took 7.4 minutes at two threads and peaked at 5.8 GB
(``flow.log``). The layout
holds kn_cluster_fill at full size and the logic of ``kn_occ.v``,
``kn_ocache.v`` and ``kn_loc_walk.v`` that the sub-unit layouts leave out.

Synthesis of the whole design
-----------------------------

``make synth`` synthesizes and times kn_top at full size. On the release
commit it took 6 min 22 s of wall time at two threads beside the CI run and
peaked at 7.5 GB. The
netlist has 2,293,482 cells, 545,799 of them registers, in 1,680,561 um2.
The layout estimate meets the clock with 5.9 ps to spare. The netlist's own
worst slack, with ideal wires and no buffering, is -1,406.0 ps. The worst
estimate paths (``build/synth/kn_top/estimate.txt``) are these:

=======================================================  ==========
Path                                                     Slack (ps)
=======================================================  ==========
Cluster 3, the occurrence step unit's ``tick_reg[4]``    +5.9
to list 3 of its ready store, ``place_data_reg[2][20]``
The same path to ``place_data_reg[2][41]``               +6.0
``rst_n`` to ``s_axil_wready``                           +18.9
``rst_n`` to ``s_axil_arready``                          +22.0
``irq_status_reg[20]`` to ``irq``                        +161.0
=======================================================  ==========

The third and fourth rows are the reset's paths to the engine's READY
outputs, which synthesis of the whole design times, while it leaves ``rst_n`` into
registers to layout (see Constraints). The synthesizer's
figures move by tens of picoseconds between near-identical netlists, so a
small change can move the margin by as much.

Synthesis builds large repeated modules apart and gives each of their ports
a time budget. An output driven by a register typically has to settle about
200 ps after the clock edge, so a register that also drives wide loads in
its own unit, or an output that passes a gate, is where the estimate fails
first. Every unit's ``busy`` therefore comes from a register (architecture
document, "Busy and idle"). The walk engine drives ``m_walk_valid`` from a
copy of its output buffer's valid register that loads nothing else, and
each cluster takes the index fields from a register copy of its own in
``kn_top``. ``keep`` attributes hold these copies apart, because synthesis
would otherwise join them with their twins.

What the unit layouts leave out
-------------------------------

kn_top is laid out unit by unit, as the requirements allow above 40,000
cells, and never whole. At the smallest sizes its parameters give (those of
the netlist tests below) it still has about 530,000 cells. Beyond wiring,
``kn_top.v`` holds logic of its own that no unit layout contains:

- the idle gathering, a register of the transfers between units
  (``link_busy_reg``) and the ``ENGINE_IDLE`` register that joins it with
  every unit's registered busy signal,
- the gates that turn handshakes into counter events for kn_count_sum
  (which is laid out as a unit of its own),
- the register slices that carry summaries and records from each cluster
  and the read decoder to the result writer, with the ``offered_reg`` flag
  that holds a summary back behind its context's records,
- the register slices of finished walks between each cluster and the
  shared contig stage,
- the per-cluster copies of the index registers, and
- the mapping of each cluster's per-port read streams onto the ports, which
  is wiring alone.

These paths are timed only by ``make synth`` of the whole design.

kn_cluster_fill is not laid out on its own. It is laid out at full size
inside the kn_cluster layout and proved equal to its RTL there. Alone, at
three entries a fill queue, its equivalence check ended without an answer on
an earlier RTL, because the checker found no relation between the registers
of the netlist and those of the RTL, so it stays out of the list.

Units that are split for layout leave out the logic of their own top file:
``kn_occ.v`` (the crossing queues, the local index copies and the busy
count, since the picks are laid out as kn_occ_pick), ``kn_ocache.v`` (the
direct buffers and the lane switch) and
``kn_loc_walk.v`` (the bank choice, the round-robin over the done queues and
the output buffer). All three are inside the kn_cluster layout. ``kn_ret.v``
and ``kn_rdec.v`` are inside their whole layouts.

Netlist tests
-------------

``make netlist`` synthesizes kn_top at a reduced size and runs one count job
on its netlist, with the platform's cell models and our simulation models of
the RAM macros. The sizes are set by kn_top's own parameters:

==============  =========  ============
Parameter       Full size  Netlist test
==============  =========  ============
``CLUSTERS``            4             1
``CONTEXTS``          512             4
``LIST_DEPTH``         64            16
``LINES``           1,024            64
``MSHRS``              64             2
``PORT_IDS``          256             8
``WALKS``             512             4
``EPOCHS``            128             8
``CONTIGS``        16,384           256
==============  =========  ============

At these sizes the netlist has 529,432 cells, 154,327 of them registers,
on the release RTL (``make netlist-synth``), and the layout estimate meets
the clock with 24.6 ps to spare. At the sizes of the small top-level tests,
with four clusters and the full cache, list and contig sizes, it had
1,146,127 cells on an earlier RTL.
Most of the cut comes from the single cluster. Much of what remains is set
by the design rather than by a parameter, such as the 512-bit line buffers
and pipeline registers of the cache, the fill path and the occurrence unit.
``make netlist-units`` synthesizes the same netlist with each unit kept as a
module of its own and counts its cells (all instances together). It was not
run again on the release RTL, so the counts below are from an earlier RTL,
before the ready stores:

=====================  =========  =======
Unit                   Instances    Cells
=====================  =========  =======
kn_ocache                      1   82,085
kn_ret                         1   63,745
kn_ctx                         1   47,935
kn_mport                       4   47,508
kn_occ                         1   45,705
kn_cluster_fill                1   44,972
kn_rdec                        1   43,841
kn_loc_contig                  1   38,850
kn_host                        1   25,448
kn_loc_walk                    1   24,020
kn_dma                         1   23,563
kn_cluster_req                 1    8,477
kn_top and kn_cluster          1    4,321
kn_kmer                        1    2,506
kn_err                         1    1,421
kn_count_sum                   1      186
Total                             504,583
=====================  =========  =======

The total is about 7 % above the flattened netlist, because no logic is
shared or moved across the kept borders.

The testbench (``dv/netlist/tb_netlist.v``) is plain Verilog, so that the
same test runs in the simulator (``test-netlist-count``) and in Icarus
Verilog (``test-netlist-count-icarus``). It plays the register host, the host
memory and the four DRAM ports, the last with a fixed latency of 24 cycles.
The index, the reads and the expected results are written into
``dv/tests/cases/netlist_count.vh`` by ``dv/netlist/gen_count_job.c`` from the
reference model (``make netlist-case``). The job has eight reads on a genome
of 2,000 bases: forward and reverse-complement matches, a read of exactly 12
bases and one of 7, a read with an N, a lowercase read and a random read that
does not occur. A count job's results do not depend on the sizes above, so
the case did not change with them. ``test-netlist-count-rtl`` runs the same
job on the RTL at the same sizes, which the make rule passes to the
testbench as defines.

The netlist starts from X and is held in reset for eight cycles. From the
end of reset on, every control output (every VALID and READY, and ``irq``)
must be known at every clock edge. The test then checks the ID register, the
completion interrupt, ``CPL_PROD``, the completion record and all eight
summary entries against the model.

After the count job the testbench posts one more descriptor, a valid SMEM
descriptor except for its job byte of 0x8C. It checks that descriptor's
completion record (DESC_FAULT, its tag, sequence number 1, job byte 0x8C and
zero counts), the ring's error code, ``IRQ_STATUS``, and that the
descriptor's result area is left untouched. The host then clears the error
bit and posts a third descriptor, a valid SMEM job except for a nonzero
reserved byte, with only the error interrupt enabled. It must complete
DESC_FAULT and raise the error interrupt again, while the ring's error code
stays the first one (0x07).

Both simulators run the netlist without specify paths and timing checks.
Icarus Verilog needs about 7 GB of memory for the netlist.

=============================  ================================================
Test                           Result
=============================  ================================================
``test-netlist-count-rtl``     Passed in 1 s, with the completion interrupt
                               at cycle 2,325, the DESC_FAULT completion
                               interrupt at cycle 2,381 and the second
                               DESC_FAULT's error interrupt at cycle 2,432.
``test-netlist-count``         Passed in 8 s (10 CPU-seconds). No control
                               output was unknown after reset, and the three
                               interrupts came at the RTL's cycles.
``test-netlist-count-icarus``  Passed in 762 s of wall and 571 s of CPU
                               time, with the three interrupts at the RTL's
                               cycles.
=============================  ================================================

The figures are from one run of ``make netlist`` on the release commit,
which took 14 min 10 s in all beside the CI run (its peak memory was not
recorded). None
of these tests is
part of ``make test``, because the synthesis of the netlist alone takes over
two minutes.
