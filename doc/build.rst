Building and testing
====================

Everything runs from the top Makefile. The commands of the simulator,
synthesis, the router, the equivalence checker and the elaboration check are
kept in ``tools/``, whose README gives the versions and which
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
                                       Needs rumur, from the apt package
                                       ``rumur``, which ``.ci/run`` does
                                       not install.
``make model-variants``                Runs the deliberately broken copies
                                       of the Murphi models, each of which
                                       must end in a counterexample (not in
                                       CI).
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
targets     ``make targets``, the three target runs (performance runs
            stopped at their window's end)
formal      ``make formal`` with ``CI_JOBS`` proofs at a time
mutants     ``make mutants-ci`` with ``CI_JOBS`` rows at a time
==========  ==============================================================

Every test of the test and targets steps counts as one check, and every
other step counts as one. A test fails when it reaches its wall-clock limit
(``TEST_TIMEOUT``, 1,800 s, and 2,400 s for the whole performance runs). A test
listed in ``dv/known_failures.txt`` is reported as known and does not fail
the run, and mutant survivors are listed but do not fail it either. At the
end the run prints each step's wall and CPU time and the totals, then
``N passed, N failed`` as its last line, and it fails if any check failed.

With eight or more jobs the targets step runs beside coverage, which takes
six. The target runs are long simulations, and run last they would
leave six cores idle for their whole length. With fewer jobs they run last,
because sharing two cores with coverage would stretch them towards their
limit.

The mutant run takes the result of each catching test on the unchanged
design from the test step, which has just run the same test on the same
tree (``MUTANT_BASELINE``). Run alone, ``make mutants-ci`` runs those
baselines itself.

Target checks
~~~~~~~~~~~~~

The requirement's three targets are checked at full size by
``test-top-target-smem`` and ``test-top-target-locate``, and the SMEM
targets again with re-seeding on by ``test-top-target-smem-reseed``. Each is
a performance run of the top-level verification document ("Long runs"), with
the same seed and plusargs as ``test-top-perf-smem``,
``test-top-perf-locate`` or ``test-top-perf-smem-reseed``, stopped by
``+window_only`` once its window has closed and its figures are checked. Up
to that point the two are the same
simulation, so the target run measures the same cycles as the whole run and
prints the same figures, to the last digit. What the target run leaves out
is the drain after the window, in which the whole run waits for every batch
and checks every result and the counters' totals against the model. That
drain is most of a whole run, which therefore stays in ``make
test-top-long``.

Every run uses the fixed 300-cycle DRAM latency on a 4 Mb genome, so bucket
reads are random, and every figure comes from the engine's own counters
over a window. A run fails when a figure is under its target, so a missed
target fails CI.

=============================  ======  ==========================  ===============================
Figure                         Target  Window                      Make target
=============================  ======  ==========================  ===============================
Bucket reads per cycle, at     0.75    30,000 cycles from cycle    ``make test-top-target-smem``
the slowest of the four ports          20,000 after the doorbells  (``make test-top-perf-smem``)
Extension steps per cycle      1.5     the same window             ``make test-top-target-smem``
Both SMEM figures, re-seeding  0.75,   the same window             ``make test-top-target-smem-reseed``
at length 28 and width 10      1.5                                 (``make test-top-perf-smem-reseed``)
Located positions per cycle    0.12    50,000 cycles from cycle    ``make test-top-target-locate``
                                       100,000                     (``make test-top-perf-locate``)
=============================  ======  ==========================  ===============================

The measured figures are in the README. On the RTL before the pick-time
reservations both SMEM runs printed bucket reads of 0.957, 0.935, 0.940 and
0.938 a cycle at the four ports and 3.465 steps a cycle, and the target run
took 178 CPU-seconds against 17.3 CPU-minutes for the whole run. Note that
the locate figure is only a few percent over its target, so a change that
costs the locate path even a little throughput fails CI.

Run time
~~~~~~~~

The run must stay within 45 minutes on eight cores and 3.5 CPU-hours, so
that a machine with two cores still ends within the two hours that CI
allows. Every test writes its wall and CPU seconds to
``build/test/<name>/cpu``, the test summary lists the five slowest tests by
CPU time and their sum, and ``make ci`` prints the times of each step.

The figures below are the step times of the release run, ``.ci/run`` from a
clean clone of a7f148e with an empty ``HOME`` at its default of eight jobs,
on the eight-core machine while ``make synth`` and then ``make netlist`` used
two threads beside it. The CPU time of a step is that of its finished child
processes. The target runs go beside coverage, which takes six jobs.

==========  =========  =========
Step        Wall       CPU
==========  =========  =========
lint        0:59       1:00
test        12:57      1:32:03
elab        0:01       0:01
coverage    6:49       31:44
targets     1:23       3:20
formal      1:20       9:30
mutants     0:39       4:26
total       22:45      2:22:04
==========  =========  =========

The run meets both limits. Its load was not recorded step by step, and a
test's CPU time grows with the load, so the figures of runs on different
days and loads do not compare closely. On two cores the run is expected to
take about 71 of CI's 120 minutes; no run was made there.
For release 1.0, three changes cut the cost of the run. The bound checkers keep incremental models (the verification
document, "Checker cost"): the ready store's checker works only on the edges
where its store is not empty and quiet, and the memory port, cache bank and
walk checkers update only the entries that a cycle names. Five full-size
tests take shorter stimulus with the same checks (one round of random
batches, four batches a ring in the DRAM error tests and smaller batches in
the index register test), which saved about 260 CPU-seconds. The coverage
builds share the simulator's runtime library and the benches' C sources,
and clang, where it is installed, compiles the top-level model's fast path
(``.ci/run`` installs it), which cut ``make coverage`` from 48 to 40
CPU-minutes in a paired run at four jobs.

How much of the whole cut comes from these changes was not measured on an
idle machine. ``make -j8 test`` on the tree before them took 8,311
CPU-seconds while other runs held the load average between 30 and 45, and
release 1.0's release run took 5,903 CPU-seconds in its test step at a load of
about 10. A test's CPU time grows with the machine's load, and an
earlier run of nearly the same tests at a load near 20 had taken 4 hours 58
minutes, so figures from different days and loads do not compare closely.

Before time 0 a top-level test spends about 8 CPU-seconds on the testbench,
at small and at full size alike (a run stopped at time 1). A run from the
simulator's cache shows how much of a test is build. The cache keeps built
benches in a folder, where a run with another seed or other plusargs finds
them, and on the occurrence unit's bench without a random start a second run
from it took 3.4 CPU-seconds against 8.6 for the first. It stores nothing,
though, for a run with a random two-state start or with C sources, and every
test but ``test-ocache-xstart`` has one or both. The cache would save nothing
as the tests stand, so CI does not use it. Every run takes one build thread
and one simulation thread, which at eight runs at once cut a run's CPU time
by about a third (``tools/``).

The top-level tests load the reference model as a library that make builds
once, where the simulator used to compile its sources in every run, which
saves 2 to 9 CPU-seconds a run. Most of a top-level run's cost that does not
grow with its cycles is paid after time 0, so a smaller genome does not
reduce it.

``make test`` starts the full-size tests and the longest small ones first
(``TESTS_FIRST`` in ``dv/tb/top.mk``), so that none of them starts late and
stretches the end of the step. No test is left out of a run to save time.

On a machine with two cores each test has a core to itself, so its wall
time is about its CPU time, and the slowest test must stay well under its
limit. In the release run the slowest were ``test-top-smem-list`` (212 CPU-seconds),
``test-top-port-hold-release`` (172), ``test-top-abort`` (168),
``test-top-port-hold-locate`` (164) and ``test-top-port-hold-smem`` (153),
and the target runs took 68 and 146. The default limit is
1,800 s, because on a loaded eight-core machine a test of about 460
CPU-seconds (``test-top-abort`` on the RTL with the ready stores) once took
1,189 s of wall time.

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
