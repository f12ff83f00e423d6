Building and testing
====================

Everything runs from the top Makefile. The commands of the simulator and of
synthesis are kept in ``tools/``, whose README gives the versions and which
tool runs each step. Build outputs go to ``build/``, which is never committed.

=====================================  =====================================
Command                                What it does
=====================================  =====================================
``make lint``                          Verilator ``-Wall`` and slang on the
                                       library and the shipped build, as
                                       simulated and with macros. Any
                                       warning fails.
``make test``                          Every unit and top-level test, in
                                       parallel with ``-j``. Prints one line
                                       per test with its wall and CPU
                                       seconds, the slowest tests and
                                       ``N passed, N failed``.
``make elab``                          Elaboration check of the whole design
                                       for latches, combinational loops and
                                       undriven or multiply driven nets.
``make synth UNIT=kn_occ``             Synthesis of one unit (or of
                                       ``kn_top`` without ``UNIT``) at
                                       480 MHz in ASAP7. Area and worst
                                       slack go to
                                       ``build/synth/<unit>/report.txt``.
``make mutants UNIT=kn_occ``           Draws the unit's share of the mutant
                                       table (``TEST=`` names the catching
                                       test).
``make mutants-ci``                    Runs the mutants of the units listed
                                       in ``dv/mutant_units.txt``.
``make model``                         Runs the Murphi models (not in CI).
``make mutant-proofs``                 Runs the eqy proofs of the mutant
                                       survivors that are equivalent (not in
                                       CI, about 40 minutes).
``make targets``                       The performance runs that check the
                                       requirement's three targets at full
                                       size (see below).
``make ci``                            What CI runs: lint, test, elab,
                                       coverage, formal, mutants-ci and
                                       targets, with one final summary.
``make pnr``                           Synthesis, layout at two corners,
                                       report check and equivalence check of
                                       each unit, or of one with ``UNIT=``
                                       (not in CI). The layout document
                                       gives the units, sizes and results.
``make netlist``                       Synthesis of ``kn_top`` at a reduced
                                       size and the count job on its
                                       netlist from X, in the simulator and
                                       in Icarus Verilog (not in CI).
``make coverage``                      Line, branch and cover-point
                                       coverage under Verilator of every
                                       unit test and the listed top-level
                                       tests.
``make coverage-all``                  The same with every top-level test
                                       (not in CI, several hours).
=====================================  =====================================

Continuous integration
----------------------

CI runs ``.ci/run``. It installs the distribution packages that the run
needs, fails at once if a program that a step calls is missing, and then
calls ``make ci``, which runs the steps below from ``scripts/ci.sh``. The run
must pass with an empty ``HOME``. ``CI_JOBS`` sets the number of parallel
jobs, which is every core by default.

==========  ==============================================================
Step        What it runs
==========  ==============================================================
lint        ``make lint``
test        ``make test`` with ``CI_JOBS`` jobs, every unit and top-level
            test except the long runs
elab        ``make elab``
coverage    ``make coverage`` with at most six jobs
targets     ``make targets``, the two performance runs that check the
            requirement's targets
formal      ``make formal`` with ``CI_JOBS`` proofs at a time
mutants     ``make mutants-ci`` with ``CI_JOBS`` rows at a time
==========  ==============================================================

Every test of the test and targets steps counts as one check, and every
other step counts as one. A test fails when it reaches its wall-clock limit
(``TEST_TIMEOUT``, 900 s, or 2,400 s for the performance runs). A test
listed in ``dv/known_failures.txt`` is reported as known and does not fail
the run, and mutant survivors are listed but do not fail it either. At the
end the run prints each step's wall and CPU time and the totals, then
``N passed, N failed`` as its last line, and it fails if any check failed.

With eight or more jobs the targets step runs beside coverage, which takes
six. The two performance runs are long simulations, and run last they would
leave six cores idle for their whole length. With fewer jobs they run last,
because sharing two cores with coverage would stretch them towards their
limit.

The mutant run takes the result of each catching test on the unchanged
design from the test step, which has just run the same test on the same
tree (``MUTANT_BASELINE``). Run alone, ``make mutants-ci`` runs those
baselines itself.

Target checks
~~~~~~~~~~~~~

The requirement's three targets are checked at full size by two of the
performance runs of the top-level verification document ("Long runs").
``test-top-perf-smem`` measures bucket reads per cycle at each port and
extension steps per cycle on the SMEM mix, and ``test-top-perf-locate``
measures located positions per cycle on the locate mix at s = 5. Both run
against the fixed 300-cycle DRAM latency on a 4 Mb genome, so bucket reads
are random, and every figure comes from the engine's own counters over a
window. A run fails when a figure is under its target, so a missed target
fails CI.

=============================  ======  ========  ===============================
Figure                         Target  Measured  Make target and window
=============================  ======  ========  ===============================
Bucket reads per cycle, at     0.75    0.935     ``make test-top-perf-smem``,
the slowest of the four ports                    30,000 cycles from cycle
                                                 20,000 after the doorbells
Extension steps per cycle      1.5     3.465     ``make test-top-perf-smem``,
                                                 the same window
Located positions per cycle    0.12    0.1206    ``make test-top-perf-locate``,
                                                 50,000 cycles from cycle
                                                 100,000
=============================  ======  ========  ===============================

Note that the locate figure is only 0.5% over its target, so a change that
costs the locate path even a little throughput fails CI.

CI uses the runs' own windows. A shorter window would save almost nothing,
because after the window each run waits for every batch to complete, checks
every result against the model and compares the counters' totals with it,
and that drain is most of the run. ``make test-top-perf-smem`` ran 873,267
cycles from the first doorbell, of which its window ends at 50,000, and its
window figures were printed after about 4.5 of its 17.3 CPU-minutes.
``make test-top-perf-locate`` ran 1,744,892 cycles, of which its window ends
at 150,000, and its figure was printed after about 5.5 of its 23.8
CPU-minutes. A window of half the length would therefore save a few percent
of a run, and the figures were not measured over shorter windows for that
reason.

Run time
~~~~~~~~

The run must stay within 45 minutes on eight cores and 3.5 CPU-hours, so
that a machine with two cores still ends within the two hours that CI
allows. Every test writes its wall and CPU seconds to
``build/test/<name>/cpu``, the test summary lists the five slowest tests by
CPU time and their sum, and ``make ci`` prints the times of each step.

The figures below were measured step by step on the shared eight-core
machine while other jobs held its load average between 40 and 75, so the
wall times say little and the CPU times can be high by about a third
(``test-top-single`` took 34 CPU-seconds at a load of 3 and 41 to 47 at a
load of 50 to 70). ``make ci`` was not run whole under that load.

==========  ===================  =============================================
Step        CPU time             Measured with
==========  ===================  =============================================
lint        1.5 minutes          ``make lint``
elab        2 seconds            ``make elab``
test        not measured whole   single tests, below
coverage    not measured here    the verification document gives its parts
targets     41 minutes           ``make test-top-perf-smem`` (17.3 minutes)
                                 and ``make test-top-perf-locate``
                                 (23.8 minutes), each run with
                                 ``TEST_TIMEOUT=7200``, because under the load
                                 they had reached their 2,400 s limit after
                                 12 CPU-minutes
formal      7 minutes            ``make formal FORMAL_JOBS=2``, in which two
                                 proofs stopped at their 900 s wall-clock
                                 limit under the load
mutants     6 minutes            ``make mutants-ci MUTANT_JOBS=1``, of which
                                 the 12 baselines took about 1 minute
==========  ===================  =============================================

Before time 0 a top-level test spends about 8 CPU-seconds on the testbench,
at small and at full size alike (a run stopped at time 1). The simulator
also runs seven threads beside the simulation, which are busy early in a run
and idle later. In ``test-top-counters-full`` they took 4.8 of its 8.3
CPU-minutes, and in ``test-top-perf-smem`` 3.3 of the 9.3 it had used when
they were read. A run from the simulator's cache shows how much of a test is
build. The cache keeps built benches in a folder, where a run with another
seed or other plusargs finds them, and on the occurrence unit's bench without
a random start a second run from it took 3.4 CPU-seconds against 8.6 for the
first. It stores nothing, though, for a run with a random two-state start or
with C sources, and every test but ``test-ocache-xstart`` has one or both.
The cache would save nothing as the tests stand, so CI does not use it.
Sharing builds would need a random start that the simulator can cache.

``make test`` starts the full-size tests and the longest small ones first
(``TESTS_FIRST`` in ``dv/tb/top.mk``), so that none of them starts late and
stretches the end of the step. No test is left out of a run to save time.

On a machine with two cores each test has a core to itself, so its wall
time is about its CPU time, and the slowest test must stay well under its
limit. The slowest tests measured are the two performance runs (17.3
CPU-minutes for SMEM and 23.8 for locate, against 2,400 s),
``test-top-counters-full`` (499 CPU-seconds, against 900 s), and
``test-top-full-batch-full`` and ``test-top-random-full`` (197 each). The
other full-size tests were not timed one by one. On such a machine the 3.5
CPU-hours come to about 105 minutes of the 120 that CI allows.

File lists
----------

``rtl/kn_top.f`` is the shipped build (library, units and ``kn_top``), and
``rtl/kn_chk.f`` lists the bound checkers. Paths in a file list are relative
to the list, and lists are read with ``-F``. Testbench lists include these
two. Synthesis and the elaboration check define ``KN_MACROS``, so RAMs above
4,096 bits become macros there. The elaboration check reads the macro models
as trusted black boxes, because their bodies are simulation code that is never
built.

Tests and mutants
-----------------

The verification layout document describes how a unit adds its tests, when a test passes, and
how mutants are drawn and judged.
