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
                                       per test and ``N passed, N failed``.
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
``make ci``                            What CI runs: lint, test, elab and
                                       mutants-ci, with one final summary.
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
                                       tests (not in CI yet).
``make coverage-all``                  The same with every top-level test
                                       (not in CI, several hours).
=====================================  =====================================

CI runs ``.ci/run``, which installs the distribution packages it needs and
then calls ``make ci``. Every test counts as one check, and lint, elab and
mutants-ci count as one each. The run ends with ``N passed, N failed`` and
fails if any check failed. A test listed in ``dv/known_failures.txt`` is
reported as known and does not fail the run. Mutant survivors are listed but
do not fail it.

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
