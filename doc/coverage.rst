.. ============================================================================
.. coverage.rst : line and branch coverage of the RTL
.. ============================================================================

=============================
Lacquer-TSN RTL coverage
=============================

1 Measurement
=============

``make coverage`` measures the line and branch coverage of the RTL under
``rtl/`` and counts the cover points of the test plan. It fails when lines
or branches in total are below 90%, when a test of the run fails, or when a
cover point was missed.

The simulator counts no line or branch coverage, so the tests of the
coverage run are built and run on Verilator. Their models are built with
line coverage and without toggle coverage. The configuration file
``dv/coverage/rtl_only.vlt`` turns coverage off in ``dv/``, so the
testbenches, checkers and reference model add no points and cost no run
time.

Each test writes its own ``coverage.dat``. Only tests that pass are merged,
and a test that fails, also a known failure, is listed as left out. The
merged file is written as lcov records, in which a line is a ``DA`` record
and a branch is one arm of an ``if`` or ``case`` (``BRDA``). The figures
are counted per unit, the folder below ``rtl/``, after the exclusions of
section 3. A module is counted once for all its instances and parameter
sets. A source file of ``rtl/lq_rtl.f`` with always blocks that gives no
point was not elaborated by any test and fails the run. A file of
assignments and instances alone carries no points and is listed in the
summary.

The outputs are placed in ``build/coverage/report``.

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

``dv/coverage/tests.list`` names the tests of the run, taken from
``dv/tests.list`` and ``dv/tests_long.list`` with their seeds and plusargs.
A test written for the simulator is run on Verilator instead. The list
contains every unit test that runs on Verilator and the whole-switch tests
of the default build below. The whole-switch tests were chosen
with ``dv/coverage/choose_tests.py``, which takes the unit tests as given and then
adds, one at a time, the whole-switch test that reaches the most points not
yet reached, until none adds a point.

The flow meter model test (``psfp_meter_model_sim``) is not in the list,
because its file list leaves out the scheduling part of the reference model
and does not link on Verilator. The reduced build and ``tb_bringup`` would
each need another whole-switch model and are not run. Code that only the
reduced build elaborates therefore gives no points and is not counted.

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
and the report reads these lines from the logs of the tests that passed. Two
sets of runs are read: the coverage run itself and the last ``make test``,
whose runner writes ``build/results.tsv``. The whole-switch tests that reach
most cover points run on the simulator in ``make test`` and are not repeated
on Verilator. A name that no passing test printed is a miss. Without
``build/results.tsv`` the run fails. A name printed by a test but absent
from the plan is listed and not counted.

5 Continuous integration
========================

``make coverage`` is not yet a step of ``.ci/run``. No whole run of it has
ended, two of its whole-switch tests exceed the runner's 2,400 s limit on
the coverage model, and its time on a quiet machine is not known, so a step
in continuous integration would fail every landing. It runs by hand. When it
joins, the step counts the tests of the coverage run from the runner's
summary line and one check each for the figure (``PASS coverage`` or
``FAIL coverage``) and for the cover points (``PASS cover_points`` or
``FAIL cover_points``).

The coverage models are compiled at ``-O0``. At ``-Os`` the compile of the
whole-switch model with coverage had not ended after 30 minutes of
processor time, while at ``-O0`` it took about 12 minutes of wall time with
four jobs on the loaded development machine. Each compile of a model runs
in a session of its own, because the kernel's per-session scheduling groups
otherwise give the four compiles together the share of a single test.

6 Results
=========

The whole-switch model with coverage was built to its end for the first
time on the development machine. Its first build at ``-O0`` took 11 minutes
42 seconds of wall time with four jobs, at a load of about 35 on eight
cores, with 0.57 GB of peak memory in one process (Verilator's front end).
With the compiler cache filled, a rebuild took 4 minutes 29 seconds. Its
runs are slower than the simulator's: ``top_reset_tx_sim`` took 456 s of
processor time, ``top_shaper_mix_sim`` 413 s and ``top_host_stream_vlt``
355 s.

The whole-switch tests of the list are ``top_unicast_flood_vlt``,
``top_vlan_tags_vlt``, ``top_host_stream_vlt``, ``top_reset_tx_sim``,
``top_dr4_race_sim``, ``top_sched_launch_sim``, ``top_sched_step_sim`` and
``top_shaper_mix_sim``. Of those that ended, the chooser took
``top_shaper_mix_sim`` (3,741 points beyond the unit tests that had ended),
``top_host_stream_vlt`` (63) and ``top_reset_tx_sim`` (30).
``top_sched_step_sim`` fails on Verilator, with three held frames of port 8
launched 48.9 ns after their window opened against 42.3 ns within one port
clock, although it passes on the simulator. It is left out of the merge.

A whole ``make coverage`` did not end before this revision. The figures
below merge the 18 runs that had passed, among them only 15 of the 45 unit
tests, so the units whose unit tests had not yet run (``fwd``, ``parse``,
``psfp``, ``csr``, ``oq``) are far below their earlier figures. They are
given in the following table.

.. list-table:: Coverage of the first 18 runs
   :header-rows: 1
   :widths: 25 20 10 20 10

   * - Unit
     - Lines hit
     - %
     - Branches hit
     - %
   * - ``rtl/buf``
     - 1,039 of 1,048
     - 99.1
     - 1,228 of 1,243
     - 98.8
   * - ``rtl/common``
     - 72 of 72
     - 100.0
     - 85 of 86
     - 98.8
   * - ``rtl/csr``
     - 200 of 218
     - 91.7
     - 100 of 115
     - 87.0
   * - ``rtl/egr``
     - 171 of 195
     - 87.7
     - 170 of 195
     - 87.2
   * - ``rtl/fwd``
     - 435 of 556
     - 78.2
     - 142 of 186
     - 76.3
   * - ``rtl/gate``
     - 573 of 594
     - 96.5
     - 656 of 689
     - 95.2
   * - ``rtl/include``
     - 26 of 26
     - 100.0
     - 26 of 26
     - 100.0
   * - ``rtl/mac``
     - 1,073 of 1,192
     - 90.0
     - 1,252 of 1,399
     - 89.5
   * - ``rtl/oq``
     - 268 of 298
     - 89.9
     - 276 of 321
     - 86.0
   * - ``rtl/parse``
     - 329 of 417
     - 78.9
     - 192 of 231
     - 83.1
   * - ``rtl/psfp``
     - 659 of 994
     - 66.3
     - 195 of 360
     - 54.2
   * - ``rtl/time``
     - 401 of 409
     - 98.0
     - 480 of 491
     - 97.8
   * - ``rtl/tsel``
     - 333 of 373
     - 89.3
     - 311 of 372
     - 83.6
   * - Total
     - 5,579 of 6,392
     - 87.3
     - 5,113 of 5,714
     - 89.5

A later merge of 36 runs, with ``top_unicast_flood_vlt`` and
``top_vlan_tags_vlt`` and 31 unit tests, gave 91.0% of lines and 93.8% of
branches in total, ``rtl/egr`` at 92.3% and 92.8% and ``rtl/tsel`` at
90.3% and 89.3%. It is not a whole run either: tests were being run again
in the same work folders while it was taken, and ``rtl/gate`` (44.8%) and
``rtl/mac`` (85.2%) lack unit tests whose files were missing at that
moment. ``top_dr4_race_sim`` and ``top_sched_launch_sim`` reached the
wall-clock limit of 2,400 s (about 965 s of processor time) on the loaded
machine and gave no data.

``rtl/egr/lq_egr.v`` now has points, so the run no longer fails for a file
without them. In the first 18 runs ``rtl/egr`` is at 87.7% of lines
and 87.2% of branches and ``rtl/tsel`` at 89.3% and 83.6%. Most of the holes left are in ``lq_egr_port.v`` (44) and
``lq_tsel_port.v`` (90). No exclusion was added.

The cover points were counted over these runs and the simulator runs of 22
whole-switch tests in ``make test``. 44 of the 45 were reached.
``stamp_in_step_window`` was missed: ``top_time_step_sim`` passed with no
stamp inside a step or set window.
