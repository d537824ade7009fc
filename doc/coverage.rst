.. ============================================================================
.. coverage.rst : line and branch coverage of the RTL
.. ============================================================================

=============================
Lacquer-TSN RTL coverage
=============================

1 Measurement
=============

The line and branch coverage of the RTL under ``rtl/`` is taken from the
tests of ``make test`` that run on Verilator. Every Verilator model is built
with line coverage and without toggle coverage, so each such test is run
once, and that run both checks its results and gives its coverage. The
simulator counts no coverage. The configuration file
``dv/coverage/rtl_only.vlt`` turns coverage off in ``dv/``, so the
testbenches, checkers and reference model add no points and cost no run
time.

``make coverage`` reads the results file of the last ``make test``
(``build/results.tsv``), merges the ``coverage.dat`` of every Verilator test
that passed and checks the figure. With ``test`` among the goals of the same
make call it waits for the tests. It fails when any of the following holds:

- lines or branches in total are below 90 %,
- a Verilator test failed or timed out, or passed without a coverage file,
- a source file of ``rtl/lq_rtl.f`` with always blocks has no point,
- a cover point of the test plan was not reached, unless every run of the
  tests that the plan names for it is a known failure, in which case the
  point is listed as missed by known failures,
- there is no results file, or the report did not end within 1,200 s.

A known failure of ``dv/known_fail.list`` is left out of the merge and
listed in the summary. The merged file is written as lcov records, in which
a line is a ``DA`` record and a branch is one arm of an ``if`` or ``case``
(``BRDA``). The figures are counted per unit, the folder below ``rtl/``,
after the exclusions of section 3. A module is counted once for all its
instances and parameter sets. A file of assignments and instances alone
carries no points and is listed in the summary.

The outputs are placed in ``build/coverage/report`` and are listed in the
following table.

.. list-table:: Outputs of ``make coverage``
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``summary.txt``
     - lines and branches hit per unit and in total, exclusions, tests left
       out, cover points reached and missed
   * - ``holes.txt``
     - every line and branch arm that no test reached
   * - ``cover_points.txt``
     - every cover point with the tests that printed it
   * - ``merged.dat``, ``merged.info``
     - merged coverage and the same as lcov records
   * - ``annotated/``
     - the sources with the count of every point

2 Tests
=======

A test runs on Verilator only while its run there adds points that no other
Verilator row reaches, as ``dv/coverage/choose_tests.py`` finds over the
coverage files of a whole ``make test``. The coverage of those rows is
merged. Every other row runs on the simulator alone, which checks unknown
values and takes a fraction of the processor time of a coverage model (for
example 17 s against 252 s for the gate list unit test). The 28 unit rows
that added no point in the last choice were taken off Verilator, and each
of them has a row on the simulator with the same testbench and test
(``mac_traffic_a_sim`` and ``buf_smoke_pool_sim`` keep the seeds of the
rows they replace). Four more rows were taken off because they added few
points for their cost: ``tsel_select_vlt`` (19 points, 171 s and a model
of 102 s), ``buf_smoke_starve_vlt`` (10 points, 220 s, now
``buf_smoke_starve_sim``), ``buf_smoke_reset_vlt`` (6 points, with the
model of 57 s they kept) and ``buf_tb_queue_sdu_vlt`` (6 points, 78 s).
Their 41 points are exercised on the simulator but no longer counted. Of the whole-switch tests, the one of the following table runs on
Verilator, and the others run on the simulator, which checks unknown
values. It was moved there from the simulator and runs nowhere else. ``top_random_init_sim`` and
``top_host_held_2s_sim`` stay on the simulator because they start from a
random two-state state, and so do the reset tests, whose checks of unknown
values on the pins are the reason for them.

.. list-table:: Whole-switch tests on Verilator
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_shaper_mix_vlt``
     - 157 points that the unit runs leave, the most of any whole-switch
       run measured on Verilator

A new top-level test is placed on the simulator. It moves to Verilator when
``dv/coverage/choose_tests.py`` shows that it adds points that no other test
reaches, because a whole-switch run there costs several times its processor
time on the simulator (section 5). The rule is given again in the header of
``dv/tests.list``.

The flow meter model test (``psfp_meter_model_sim``) has no Verilator row,
because its file list leaves out the scheduling part of the reference model
and does not link there. The reduced build and ``tb_bringup`` would each
need another whole-switch model and are not run on Verilator in ``make
test``, so code that only the reduced build elaborates gives no points and
is not counted.

3 Exclusions
============

Every exclusion is a row of ``dv/coverage/exclusions.list`` with a file
pattern, a line range and its reason. The exclusions in force are given in
the following table.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 35 15 50

   * - Files
     - Lines
     - Reason
   * - ``rtl/common/macro_models/*``
     - all
     - simulation models of the PDK's RAM macros, which the macros replace
       in layout
   * - ``rtl/common/lq_ram_1p.v``
     - 45 to 110
     - constant functions that choose the macro tiles, evaluated at
       elaboration, so no run can reach them
   * - ``rtl/common/lq_ram_1r1w.v``
     - 44 to 96
     - the same for the register file tiles

4 Cover points
==============

The cover points are the names in the last column of the cover point table
of the test plan. A test prints ``COVER name`` when it has seen the event,
and the report reads these lines from the logs of the tests of the results
file that passed, on either simulator. A name that no passing test printed
is a miss. A name printed by a test but absent from the plan is listed and
not counted.

5 Continuous integration
========================

``.ci/run`` runs ``make coverage`` as a step of its own after ``make lint
test elab``. The step counts one check for the figure (``PASS coverage`` or
``FAIL coverage``) and one for the cover points (``PASS cover_points`` or
``FAIL cover_points``), and a missing line of either is a failure.
``.ci/run`` prints the wall time and the processor time of every step. The
whole run must stay within 150 processor-minutes, so that it ends in about
80 minutes on two cores.

The coverage itself costs the whole-switch model on Verilator, the runs of
the whole-switch tests of section 2 there in place of the simulator, the
difference between the coverage models of the units and plain ones, and
the report. The figures of section 7 give each part.

6 Build options
===============

The models are compiled at ``-O0``. Verilator splits its output into files
of about 20,000 statements, which make compiles in parallel through the
compiler cache. The whole-switch model with coverage has 194 files of C++
(84 MB). 35 MB of them are initial code, which Verilator compiles without
optimization at any level, so the level acts on the other 49 MB. Its build took 657 s of
processor time at ``-O0``, 56 s of it in Verilator itself. An earlier build
at ``-Os`` had not ended after 30 minutes of processor time.

A profile of ``unicast_flood`` on Verilator at ``-O0`` (perf, 20 s of samples)
put 45 % of the time in the generated code and 48 % in small library
functions that ``-O0`` leaves out of line (shared pointer counts, deque
iterators, element access of Verilator's arrays, coroutine resumption).
Any higher level inlines these, so a run would take well under the time at
``-O0``, against a longer compile. The table of compile costs below was
taken on three of the generated files (4.4 MB of the 49 MB) at each level.

.. list-table:: Compile cost of the whole-switch coverage model by level
   :header-rows: 1
   :widths: 12 22 22 44

   * - Level
     - Precompiled header
     - Three sample files
     - Whole model, from the sample ratio
   * - ``-O0``
     - 14.3 s
     - 24.3 s
     - 657 s, measured
   * - ``-O1``
     - 14.4 s
     - 75.6 s (3.1 times)
     - about 1,220 s
   * - ``-Os``
     - 14.4 s
     - 117.9 s (4.9 times)
     - about 1,690 s
   * - ``-O2``
     - 14.9 s
     - 139.5 s (5.7 times)
     - about 1,880 s

The whole-model figures add the sample ratio to the 267 s that the fast
files take at ``-O0`` (the sample figure scaled by 49 MB over 4.4 MB). A
whole-switch run at a higher level was not measured, because no such model
was built. The gate list unit testbench was built and run at both levels
instead, with the result given in the following table. Both runs passed
with the same 9,376,312 checks.

.. list-table:: Build and run of ``gate_lists_vlt`` by level
   :header-rows: 1
   :widths: 20 20 20 20

   * - Level
     - Build
     - Run
     - Sum
   * - ``-O0``
     - 62 s
     - 219 s
     - 281 s
   * - ``-O1``
     - 132 s
     - 50 s
     - 182 s

The models stay at ``-O0`` in this revision, because only the unit
figures are measured. For the whole-switch model ``-O1`` pays if its run
(415 s at ``-O0``) shrinks by more than its build grows (about 560 s),
which the unit's run ratio of 4.4 does not give (about 320 s saved). On
the unit runs (2,536 s at ``-O0``) the same ratio would save far more than
their builds grow. That estimate has to be confirmed by a whole
``make test`` at ``-O1`` before the level is changed.

7 Results
=========

The figures below were taken by the ``make coverage`` step of ``.ci/run``
on a fresh clone of commit 8b9b314, after a whole ``make test`` with six
jobs. The 29 Verilator runs that passed were merged, and the known failures
were left out. The results are given in the following table.

.. list-table:: Coverage of the Verilator runs of ``make test``
   :header-rows: 1
   :widths: 25 20 10 20 10

   * - Unit
     - Lines hit
     - %
     - Branches hit
     - %
   * - ``rtl/buf``
     - 1,068 of 1,085
     - 98.4
     - 1,267 of 1,299
     - 97.5
   * - ``rtl/common``
     - 108 of 108
     - 100.0
     - 130 of 132
     - 98.5
   * - ``rtl/csr``
     - 218 of 218
     - 100.0
     - 269 of 269
     - 100.0
   * - ``rtl/egr``
     - 192 of 200
     - 96.0
     - 215 of 225
     - 95.6
   * - ``rtl/fwd``
     - 552 of 552
     - 100.0
     - 646 of 646
     - 100.0
   * - ``rtl/gate``
     - 645 of 673
     - 95.8
     - 744 of 783
     - 95.0
   * - ``rtl/include``
     - 26 of 26
     - 100.0
     - 26 of 26
     - 100.0
   * - ``rtl/mac``
     - 1,110 of 1,210
     - 91.7
     - 1,298 of 1,422
     - 91.3
   * - ``rtl/oq``
     - 295 of 298
     - 99.0
     - 355 of 358
     - 99.2
   * - ``rtl/parse``
     - 426 of 427
     - 99.8
     - 515 of 516
     - 99.8
   * - ``rtl/psfp``
     - 1,070 of 1,073
     - 99.7
     - 1,242 of 1,250
     - 99.4
   * - ``rtl/time``
     - 457 of 465
     - 98.3
     - 543 of 554
     - 98.0
   * - ``rtl/tsel``
     - 374 of 416
     - 89.9
     - 341 of 406
     - 84.0
   * - Total
     - 6,541 of 6,751
     - 96.9
     - 7,591 of 7,886
     - 96.3

Both totals meet the 90 % target. ``rtl/tsel`` is the one unit below it, in
lines (89.9 %) and branches (84.0 %), because its only Verilator run is
``top_shaper_mix_vlt`` since ``tsel_select_vlt`` left the list (section 2).
``rtl/common/lq_ram_macro_tile.v``, ``rtl/common/lq_ram_regfile_tile.v``,
``rtl/buf/lq_buf.v``, ``rtl/time/lq_time_tsf.v`` and ``rtl/top/lq_top.v``
carry no points. No exclusion was added. 47 of the 48 cover points were
reached. ``calendar_phases_aligned`` is printed only by
``top_latency_aligned_sim``, which was a known failure in that run, so the
report listed it as known. That test now steers the measured last byte to
each calendar phase in turn and reaches all 42 in 64 rounds (seed 804),
which has not yet been through ``make coverage``.

An earlier run, on a tree before the shortened tests, gave the processor
times of the Verilator part in the following table. The machine carried a
load of 20 to 30 on eight cores from other work, which inflates processor
times too.

.. list-table:: Processor time of the Verilator part of ``make test``
   :header-rows: 1
   :widths: 60 20

   * - Part
     - Processor time
   * - 24 coverage models, cold compiler cache but for a few small units
     - 2,034 s
   * - of which the whole-switch model (Verilator 56 s)
     - 657 s
   * - of which ``tb_lq_mac`` and ``tb_buf``
     - 301 s and 270 s
   * - 57 unit runs
     - 2,536 s
   * - ``top_shaper_mix_vlt``
     - 415 s
   * - ``unicast_flood`` (seed 201), since moved back to the simulator
     - 598 s
   * - ``make coverage`` (merge, lcov records, annotation, report)
     - 2.5 s

The simulator runs of the tests that moved were not measured in this run.
Other whole-switch runs on the simulator took 100 to 204 s in the same
conditions (``top_reduced_sim``, ``top_psfp_reduced_sim``,
``top_regs_map_reduced_sim``, ``top_time_step_sim``).
