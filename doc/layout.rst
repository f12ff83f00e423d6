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
not part of CI, because the units together take most of an hour at four
threads, and the flow's stage databases of one run take about 35 GB.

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
between the two trees (34 ps in kn_err, and 160 ps in kn_host, whose tree
reaches 419 ps at WC and 259 ps at BC).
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
second run is needed to set them. The figures now in ``flow/units.mk`` are
still the routed insertion delays to each unit's latest register (``make
pnr``), so a unit whose reference register sits earlier in its tree fails the
check until its figures are measured again.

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
In the first layouts of kn_dma and kn_ret_place, before this hook, the paths
lost the whole tree from their share and missed setup by 5 ps and 38 ps.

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
kn_rdec_check       ``m_ep_ready``                        ``fault_valid``                    20 %   A fault is reported once the epoch setup is taken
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

  corner WC reference_arrival 74.63 pin abort_req_reg[0]$_SDFF_PP0_/CLK
  corner BC reference_arrival 42.06 pin abort_req_reg[0]$_SDFF_PP0_/CLK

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

The figures below are from one call of ``make pnr PNR_JOBS=2 NUM_CORES=2``
over the 27 units of ``flow/units.mk``, on the release commit 8d8f2d4, which
took 37 minutes on the eight-core machine with the CI run, synthesis and the
netlist tests beside it.
Every unit passed. Slack is the routed worst slack after extraction, in
picoseconds, and the total negative slack of every unit was zero. The tree
columns give the routed insertion delay to the latest register at WC and BC,
which lies within 25 ps of the unit's figure in ``flow/units.mk``, and the
hold buffers are those that the flow added. Every signal net of these
layouts was routed, the router left no DRC violation, and every routed
netlist was proved equal to its RTL. ``scripts/pnr_table.py`` prints the
table from the reports of the run.

==================  ===================================================  =======  =====  =====  ====  ====  ====  ====  =======
Unit                Size                                                 Cells    Setup  Setup  Hold  Hold  Tree  Tree  Hold
                                                                                  WC     BC     WC    BC    WC    BC    buffers
==================  ===================================================  =======  =====  =====  ====  ====  ====  ====  =======
kn_err              Full                                                   1,258    295    396    30    19    75    41       80
kn_count_sum        Full                                                     414    663    754    33    19    73    40       24
kn_kmer             Full                                                  25,139    300    678    34    17   246   145      323
kn_mport            Full                                                  13,208    217    421    32    17   198   122    1,058
kn_dma              Full                                                  24,018     65    519    18    13   326   196    1,581
kn_host             Full                                                  25,253    202    562    27    15   411   252    1,358
kn_loc_contig       CONTIGS=1024 DEPTH=8                                  36,066    348    602    22    16   205   124      736
kn_ctx              CONTEXTS=128 LIST_DEPTH=16                            43,910    199    533    28    16   526   304    3,006
kn_rdec             Full                                                  37,093    235    535    22    17   402   245    1,664
kn_occ_step         Full                                                  27,731    121    529    28    19   182   114      205
kn_occ_lf           Full                                                  36,254    273    660    38    18   196   118      586
kn_occ_pick         Full                                                   3,703     87    472    41    22    92    52       67
kn_occ_lane         Full                                                  14,865    227    643    35    13   375   225    1,205
kn_cluster_req      Full                                                  18,254     89    373    36    21   151    93    1,001
kn_ocache_bank      LINES=512                                             48,223    294    561    27    18   280   175      467
kn_loc_walk_expand  Full                                                  10,691    586    735    35    18   138    85      635
kn_loc_walk_sample  Full                                                  50,531    610    726    30    17   225   143    1,262
kn_loc_walk_bank    Full                                                  14,619    222    621    50    22   327   192      695
kn_ret_epoch        Full                                                  27,311    147    531    27    20   157    99      291
kn_ret_place        Full                                                  36,291    139    502    31    18   460   275    2,921
kn_ret_cpl          Full                                                  26,133     92    484    39    21   398   242    1,115
kn_ret_out          Full                                                  29,639    405    715    30    19   186   117      434
kn_ret_loc          Full                                                  10,026    598    721    35    18   141    84      438
kn_ret_pos          Full                                                   3,494    150    443    28    19   165    89      396
kn_ret_report       Full                                                     866    570    757    32    21    75    40       25
kn_ret              CLUSTERS=1 CONTEXTS=4 EPOCHS=8                        68,054     83    541    20    16   275   169      971
kn_cluster          CONTEXTS=16 LIST_DEPTH=16 LINES=64 MSHRS=8 WALKS=16  333,844    279    577    26    18   570   339    9,613
==================  ===================================================  =======  =====  =====  ====  ====  ====  ====  =======

Cells are the synthesized netlist's, before the flow adds buffers, clock tree
and hold cells. kn_occ is laid out as its four sub-units, kn_occ_step,
kn_occ_lf, kn_occ_pick and kn_occ_lane, and the logic of ``kn_occ.v`` that
joins them is inside the kn_cluster layout. kn_occ_pick has its own
input-to-output limits (see Constraints).

Before the release call, kn_ctx, kn_cluster_req and kn_cluster were laid
out alone on the re-seeding RTL. Each met setup and hold and failed the
tree check alone: kn_ctx reached 537 ps at WC and 319 ps at BC against
figures of 513 ps and 287 ps, kn_cluster_req 151 ps at WC against 125 ps,
and kn_cluster 494 ps and 306 ps against 546 ps and 340 ps. Those figures
were measured again from these runs, kn_ctx and kn_cluster_req were laid
out again and passed, and the release call gave the same routed figures.

The first layouts of kn_dma and kn_ret_place missed setup on their
input-to-output paths, by 5 ps and 38 ps, because those paths lost the
clock tree from their share (see Constraints). That fix stands in the
layouts above.

kn_ret_place now passes. It missed hold in both attempts of the previous
round (by 152 ps at WC and 103 ps at BC, with 6,880 endpoints to repair, at
25 % utilization). Those constraints timed its 3,539 port bits against a
clock at zero latency while its own tree was about 450 ps deep, so every
input that loads a register at once had to be delayed by most of the tree.
Timed from its own tree, 1,574 endpoints missed hold after clock tree
synthesis, by at most 32 ps, and 3,058 hold buffers closed them. No RTL was
changed for it. Its tree reaches its clock pins between 160 ps and 474 ps
at WC.

Hold buffers are still needed where an input reaches a register whose clock
comes later than the reference register's, since the input holds for only
15 ps after that one. The router's timer also takes the
early arrival at the reference register against the late arrival at the
capturing register, about a tenth of the tree, which the top-level tree
would cancel on its common part.

kn_rdec is laid out whole at full size, with its three sub-units and the
logic of ``kn_rdec.v`` that joins them, in place of the three sub-unit
layouts of the previous round. kn_ret is laid out whole at the netlist
test's sizes, where it still has 68,054 cells, so that the logic of
``kn_ret.v`` (setup stages, write response registers and the busy flag) is
inside a layout. Its sub-units stay laid out at full size, because the whole
unit has 131,114 cells there.

kn_cluster is laid out whole at the reduced size that ``flow/units.mk``
gives (``CONTEXTS=16 LIST_DEPTH=16 LINES=64 MSHRS=8 WALKS=16``). Its flow
took 13 minutes at two threads and peaked at 5.7 GB. The layout holds
kn_cluster_fill at full size and the logic of ``kn_occ.v``, ``kn_ocache.v``
and ``kn_loc_walk.v`` that the sub-unit layouts leave out. An earlier layout
of kn_cluster, before the memory-path changes, needed about 65,600 hold
buffers while a register loaded straight from ``cfg_text_len`` missed hold
by 474 ps, against 14,669 now.

Previous round
~~~~~~~~~~~~~~

These figures are from ``make pnr UNIT=<unit>`` in the previous round, with
every port at 30 % of the period and 40 ps (inputs) or 20 ps (outputs) of
minimum delay against a clock at zero latency, on the RTL before the busy
registers. Those budgets do not compose at the boundaries between units. Slack
is the routed worst slack after extraction, in picoseconds, and every total
negative slack was zero. Every signal net was routed, and every routed netlist
was proved equal to its RTL.

==================  ==========================  ======  ======  ======  =====  =====  ===
Unit                Size                        Cells   Setup   Setup   Hold   Hold   DRC
                                                        WC      BC      WC     BC
==================  ==========================  ======  ======  ======  =====  =====  ===
kn_err              Full                         1,258     748     794     32     27    0
kn_count_sum        Full                           411     987    1229     34     30    0
kn_kmer             Full                         2,960     102     800     47     35    0
kn_mport            Full                        13,202     418     627     56     16    0
kn_dma              Full                        23,454      32     545     75     34    0
kn_host             Full                        25,285     222     547     95     44    0
kn_rdec_check       Sub-unit of kn_rdec          5,960     732     786     69     40    0
kn_rdec_send        Sub-unit of kn_rdec         13,606     635     791     35     24    0
kn_rdec_fetch       Sub-unit of kn_rdec         25,167     374     679     56     33    0
kn_loc_contig       CONTIGS=1024 DEPTH=8        36,173     588     711     46     18    0
kn_ctx              CONTEXTS=128 LIST_DEPTH=16  40,516     217     558     42     15    0
kn_loc_walk_expand  Sub-unit of kn_loc_walk     10,693     727    1218     47     15    0
kn_loc_walk_sample  Sub-unit of kn_loc_walk     19,386     674     755     52     18    0
kn_loc_walk_bank    Sub-unit of kn_loc_walk     14,625     674    1094     54     25    0
kn_occ_step         Sub-unit of kn_occ           5,392     300     641     49     29    0
kn_occ_lf           Sub-unit of kn_occ           7,593     365     933     56     29    0
kn_occ_lane         Sub-unit of kn_occ          14,881     276     984     52     18    0
kn_cluster_req      Full                         8,277     547     692     70     34    0
kn_ocache_bank      LINES=512, of kn_ocache     38,769     451     658     63     18    0
kn_ret_epoch        Sub-unit of kn_ret          27,811     171     513     72     33    0
kn_ret_cpl          Sub-unit of kn_ret          25,766      66     472     42     26    0
kn_ret_loc          Sub-unit of kn_ret          10,024     779    1160     60     31    0
kn_ret_out          Sub-unit of kn_ret          29,568     911    1218     73     33    0
kn_ret_pos          Sub-unit of kn_ret           3,487     317     795     55     28    0
kn_ret_report       Sub-unit of kn_ret             846     855    1163     33     32    0
==================  ==========================  ======  ======  ======  =====  =====  ===

Cells are the synthesized netlist's, before the flow adds buffers, clock tree
and hold cells. kn_rdec (46k cells) is laid out as its three sub-units, which
leaves out the roughly 1,300 cells of ``kn_rdec.v`` that join them.
kn_loc_contig and kn_ctx are laid out at reduced sizes. At ``CONTEXTS=128``
kn_ctx still holds every RAM as a macro, while at 64 contexts its RAMs fall
under 4,096 bits and become registers, which makes it larger.

kn_occ (50,353 cells) is laid out as kn_occ_step, kn_occ_lf and kn_occ_lane,
each at full size, and kn_occ_lane contains kn_occ_update. This leaves out
about 7,600 cells of ``kn_occ.v``: the issue arbiters of the two banks with
their skid buffers and parking places, the two crossing queues, the local
copies of the index registers and the busy count. kn_occ_lane holds 44
register-file macros, which need about 20,000 um2 of core with their halos,
so it is laid out at 15 % utilization. kn_cluster_req is laid out whole.

kn_cluster_fill (44,961 cells) is laid out at full size inside kn_cluster
below, and that layout passes. On its own it was tried with three
entries in each fill queue in place of four (``DEPTH=3``, 36,996 cells),
which keeps every structure of the unit. That routed layout has every net
routed and no router violation, and it meets timing at both corners, with a
worst setup slack of 782 ps at WC and 1,142 ps at BC and a worst hold slack
of 74 ps at WC and 34 ps at BC. The equivalence check then ended after 15
minutes without an answer, because it found no relation between the
registers of the netlist and those of the RTL. It ends the same way on the
synthesized netlist at ``DEPTH=3``, before layout, and on the routed one
with the reset named (after 40 minutes), so the size and not the layout
stands in its way. At two entries a
queue (``DEPTH=2``, 30,034 cells) the same check, run alone on the
synthesized netlist, proves it equal to the RTL in under a minute. The unit
therefore stays out of the list of units laid out alone.

Every one of the 2,108 data, tag and error bits that enter kn_cluster_fill
goes straight into a fill queue entry, so hold repair at BC must make up the
whole insertion delay of the clock tree on each of them. In a first layout
at 4 % utilization, which gives its pins about three to a micron of die edge
as for kn_host, the tree reached the registers after 226 ps at BC, and hold
still missed by 31 ps at BC and 17 ps at WC after the flow had added 26,000
hold buffers and reached its buffer limit. At 20 %, about six pins to a
micron, the insertion delay is near 130 ps and 18,800 hold buffers close
hold. No RTL was changed for these units.

kn_ocache (98,875 cells) is laid out as its bank, which contains the MSHRs
and the target chains. A bank has 40,090 cells at full size, so it runs at
512 lines, where its tag and data arrays are still macros. Only bank 0 is
laid out, because bank 1 differs from it only in a constant bit of each line
and MSHR number it sends. This leaves out the roughly 18,700 cells of
``kn_ocache.v`` around the banks, mostly the two direct buffers and the lane
switch with its 512-bit response registers. The cell counts at full size are
from ``make synth UNIT=kn_ocache`` and ``make synth UNIT=kn_ocache_bank``,
and the glue is the difference.
A run of the bank at full size (``make pnr UNIT=kn_ocache_bank
PNR_PARAMETERS_kn_ocache_bank=``) passed as well, with a setup slack of
450 ps at WC and 654 ps at BC, a hold slack of 63 ps at WC and 19 ps at BC,
no DRC violation and the routed netlist proved equal to the RTL.

In that round kn_cluster was laid out whole at a reduced size:

==========  ======================  =======  ======  ======  =====  =====  ===
Unit        Size                    Cells    Setup   Setup   Hold   Hold   DRC
                                             WC      BC      WC     BC
==========  ======================  =======  ======  ======  =====  =====  ===
kn_cluster  CONTEXTS=16 LINES=64    273,300      72     825     34     14    0
            LIST_DEPTH=16 MSHRS=8
            WALKS=16
==========  ======================  =======  ======  ======  =====  =====  ===

The cluster layout holds kn_cluster_fill at its full size and the glue of
kn_occ, kn_ocache and kn_loc_walk that their sub-unit layouts leave out,
so those parts are laid out and proved here at the cluster's reduced size.
At this size it still has 273,300 cells, 78,431 of them registers. By the
register names of the netlist, those sit in the cache (23,565), the
occurrence unit (16,017), the walk engine (14,296), the fill path (12,070)
and the contexts (9,792). Much of it is 512-bit line storage, such as the
fill queues and the cache's fill buffers, hit queues and direct buffers,
which does not shrink with these parameters. The walk count cannot exceed
the context count, so 16 contexts also means 16 walks.

After the clock tree, 12,165 endpoints missed hold, by up to 474 ps on a
register loaded straight from an input port (``cfg_text_len``), and the flow
inserted about 65,600 hold buffers in all to repair them. The detailed router
peaked at about 5 GB. The first run was stopped in placement when the shared
machine ran low on memory and was started again. The second was killed twice
in the detailed routing step for the same reason and was then resumed from
its global route with the same settings, so the figures above come from one
placement and one global route.

kn_loc_walk (59,929 cells in ``make synth UNIT=kn_loc_walk``) is laid out as
its three sub-units at full size, with the bank at its 256 slots. Each
cluster has one expander, one sample reader and two banks, which come to
59,329 cells when each is synthesized alone. ``kn_loc_walk.v`` itself is
left out: the bank choice, the round-robin over the two done queues and the
output buffer with its valid copy. These came to 848 cells (232 registers)
in a one-off synthesis of kn_loc_walk with the three sub-units as black
boxes, which no make target repeats.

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

The thinnest setup margin is kn_dma's 32 ps at WC, and the thinnest hold
margins are 14 to 18 ps at BC. Where hold failed (kn_cluster_fill at its
first floorplan, kn_ret_pos and kn_ret_place), the cause was the depth of
the clock tree against the 40 ps minimum input delay, and the fixes were a
register before a RAM (kn_ret_pos) and a smaller die (kn_cluster_fill).

Synthesis of the whole design
-----------------------------

``make synth`` still synthesizes and times kn_top at full size, which took
151 s of wall time at four threads and 7.9 GB on the release commit. It has
2,253,685 cells, 545,656 of them registers, in 1,655,485 um2. The layout
estimate meets the clock with 0.7 ps to spare on its worst path, a list's
last-entry register in the 12-mer unit's ready store, and with 10 ps for the
whole design, from a context unit's list bank into its issue stage. The
netlist's own worst slack, with ideal wires and no buffering, is
-1,856.3 ps. The synthesizer's figures move by tens of picoseconds between
near-identical netlists, so a small change can move the margin by as much.

Synthesis builds large repeated modules apart and gives each of their ports
a time budget. An output driven by a register typically has to settle about
200 ps after the clock edge, so a register that also drives wide loads in
its own unit, or an output that passes a gate, is where the estimate fails
first. An earlier run missed by 59.6 ps on kn_cluster's ``m_walk_valid``,
whose register also loaded the output buffer's 105 data enables. The walk
engine now drives that port from a copy of the register that loads nothing
else, and a ``keep`` attribute stops synthesis from joining the copy with
its twin.

An earlier run met the estimate by 0.1 ps. Its worst paths were
kn_occ's ``busy`` output budget, a 21-bit adder in kn_occ's step unit
(+3.8 ps) and, in kn_top, the path from the host's 12-mer base register to a
12-mer request queue entry (+6.1 ps). Every unit's ``busy`` now comes from
a register (architecture document, "Busy and idle"), and each cluster takes
the index fields from a register copy of its own in ``kn_top``. A ``keep``
attribute holds the four copies apart: in one run synthesis joined them, and
cluster 0's copy then fed cluster 1's adder (+9.9 ps).

With ``busy`` registered, the next run named these paths:

=======================================================  ==========
Path                                                     Slack (ps)
=======================================================  ==========
kn_ocache, a bank's request FIFO to ``m_mem_line``       +0.2
kn_ctx, the 12-mer queue's read pointer to               +1.0
``m_kmer_value``
kn_loc_walk_bank, the done queue's head select to        +2.3
``m_done_sa``
kn_top, kn_ctx's 12-mer queue through kn_kmer's adder    +36.3
to a 12-mer request queue entry
=======================================================  ==========

The 12-mer queue in kn_ctx is now a two-entry skid buffer, which has the
latency of the FIFO it replaced, so its port comes from registers. Each walk
bank sent its finished walks from an output register for a while too, but
that cost the locate target about 2% (architecture document, "Locate") and
was taken out, so the walk bank's path of +2.3 ps stands. On the RTL with the
occurrence unit's pick-time reservations, synthesis then gave kn_ctx's
``m_step_valid`` a budget of 89 ps after its clock, less than a register's
own delay, and the port, an OR of two registers, missed it by 62.0 ps. The
port now comes from one register that holds the same OR a cycle early.

The worst estimate paths of the run above:

=======================================================  ==========
Path                                                     Slack (ps)
=======================================================  ==========
kn_ctx, the step output register's select to             +2.8
``m_step_sym`` (135 loads)
kn_ocache_mshr, ``valid_reg`` to the ``valid`` output    +7.5
kn_occ, ``rsv_count_reg`` to the ``rsv_count`` output    +12.5
kn_ocache, a bank's ``p3_hit_reg`` to ``event_hit``      +18.4
kn_cluster_req, a port's output slice to                 +21.2
``m_port_valid``
kn_top, in cluster 0's kn_ctx, the S3 kind register      +38.5
to the S4 inputs
=======================================================  ==========

Most of these are registers that drive an output port and little else, so
their margin is set by the load of the port and leaves little to gain in
the RTL. The step port's data come from a two-way select between
the output register and the registered new state, whose select fans out to
all 135 data bits. Registering the step's data as well would cost the
cycle that the direct path saves.

What the unit layouts leave out
-------------------------------

kn_top is laid out unit by unit, as the requirements allow above 40,000
cells, and never whole. At the smallest sizes its parameters give (those of
the netlist tests below) it still has about 473,000 cells. Beyond wiring,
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
inside the kn_cluster layout and proved equal to its RTL there. Laid out
alone at three entries a fill queue, its equivalence check ended without an
answer in the previous round (see "Previous round"), so it stays out of the
list.

Units that are split for layout leave out the logic of their own top file:
``kn_occ.v`` (the crossing queues, the local index copies and the busy
count, since the picks are laid out as kn_occ_pick), ``kn_ocache.v`` (the
direct buffers and the lane switch) and
``kn_loc_walk.v`` (the bank choice, the round-robin over the done queues and
the output buffer). All three are inside the kn_cluster layout. ``kn_ret.v``
and ``kn_rdec.v`` are now inside their whole layouts.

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

At these sizes the netlist has 524,352 cells, 154,691 of them registers,
on the release RTL (``make netlist-synth``). At the sizes of the small top-level tests, with
four clusters and the full cache, list and contig sizes, it had 1,146,127.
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

Both simulators run the netlist without specify paths and timing checks.
Icarus Verilog needs about 7 GB of memory for the netlist.

=============================  ================================================
Test                           Result
=============================  ================================================
``test-netlist-count-rtl``     Passed in 1 s, with the completion interrupt
                               at cycle 2,311.
``test-netlist-count``         Passed in 10 s (16 CPU-seconds). No control
                               output was unknown after reset, and the
                               completion interrupt came at cycle 2,311, as
                               in the RTL.
``test-netlist-count-icarus``  Passed in 809 s of wall and 807 s of CPU
                               time, with the completion interrupt at cycle
                               2,311.
=============================  ================================================

The figures are from one run of ``make netlist`` on the release commit,
which took 14.5 minutes in all and peaked at 7.4 GB. None of these tests is part of ``make test``, because the synthesis of
the netlist alone takes over two minutes.
