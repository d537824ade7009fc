.. ============================================================================
.. coverage.rst : line and branch coverage of the RTL
.. ============================================================================

=============================
Lacquer-TSN RTL coverage
=============================

1 Measurement
=============

``make coverage`` measures the line and branch coverage of the RTL under
``rtl/`` and fails when either figure in total is below 90%. The simulator
counts no line or branch coverage, so the tests of the coverage run are
built and run on Verilator. Their models are built with line coverage and
without toggle coverage. The configuration file ``dv/coverage/rtl_only.vlt``
turns coverage off in ``dv/``, so the testbenches, checkers and reference
model add no points and cost no run time.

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
       out
   * - ``holes.txt``
     - every line and branch arm that no test reached
   * - ``merged.dat``, ``merged.info``
     - merged coverage and the same as lcov records
   * - ``annotated/``
     - the sources with the count of every point

2 Tests
=======

``dv/coverage/tests.list`` names the tests of the run, taken from
``dv/tests.list`` and ``dv/tests_long.list`` with their seeds and plusargs.
A test written for the simulator is run on Verilator instead. The list
contains every unit test that runs on Verilator and the four tests of the
default build of the whole switch that run on Verilator in
``make test-long``. The flow meter model test (``psfp_meter_model_sim``) is
not in the list, because its file list leaves out the scheduling part of the
reference model and does not link on Verilator. The whole-switch model with coverage is the
largest build of the run, so the other top-level tests are not in the list.
The reduced build and ``tb_bringup`` would each need another whole-switch
model and are not run either. Code that only the reduced build elaborates
therefore gives no points and is not counted.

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

4 Results
=========

The unit tests of the list were run on the development machine, 45 of them
passing and merged. ``mac_traffic_b_vlt`` is a known failure and was left
out. The whole-switch tests of the list were not part of this run, because
the whole-switch model with coverage did not finish building on the loaded
machine (30 of its 81 MB of C++ were compiled with four jobs). The time of a
whole ``make coverage`` is therefore not known. The figures are given in the following table.

.. list-table:: Coverage of the unit tests
   :header-rows: 1
   :widths: 25 20 10 20 10

   * - Unit
     - Lines hit
     - %
     - Branches hit
     - %
   * - ``rtl/buf``
     - 1,018 of 1,028
     - 99.0
     - 1,206 of 1,221
     - 98.8
   * - ``rtl/common``
     - 77 of 77
     - 100.0
     - 91 of 92
     - 98.9
   * - ``rtl/csr``
     - 205 of 205
     - 100.0
     - 253 of 253
     - 100.0
   * - ``rtl/egr``
     - 153 of 164
     - 93.3
     - 75 of 84
     - 89.3
   * - ``rtl/fwd``
     - 556 of 556
     - 100.0
     - 186 of 186
     - 100.0
   * - ``rtl/gate``
     - 555 of 576
     - 96.4
     - 161 of 173
     - 93.1
   * - ``rtl/include``
     - 26 of 26
     - 100.0
     - 26 of 26
     - 100.0
   * - ``rtl/mac``
     - 1,064 of 1,170
     - 90.9
     - 373 of 405
     - 92.1
   * - ``rtl/oq``
     - 295 of 298
     - 99.0
     - 318 of 321
     - 99.1
   * - ``rtl/parse``
     - 421 of 422
     - 99.8
     - 380 of 380
     - 100.0
   * - ``rtl/psfp``
     - 994 of 997
     - 99.7
     - 1,156 of 1,164
     - 99.3
   * - ``rtl/time``
     - 381 of 389
     - 97.9
     - 181 of 186
     - 97.3
   * - ``rtl/tsel``
     - 316 of 356
     - 88.8
     - 316 of 378
     - 83.6
   * - Total
     - 6,061 of 6,264
     - 96.8
     - 4,722 of 4,869
     - 97.0

Lines and branches in total are above the target of 90%. Lines of
``rtl/tsel`` (88.8%) and branches of ``rtl/tsel`` (83.6%) and ``rtl/egr``
(89.3%) are below it. The run still fails, because ``rtl/egr/lq_egr.v``
is only elaborated by the whole switch and so has no points without the
whole-switch tests. ``rtl/top/lq_top.v``, ``rtl/time/lq_time_tsf.v`` and
``rtl/common/lq_ram_macro_tile.v`` hold assignments and instances only.

5 Cover points
==============

The cover points of the test plan are checked inside the tests named there,
which fail when an event is missing. The tests print no line that names a
cover point, so the coverage run cannot count them, and no cover point is
reported as hit.
