==============================
Pasilla-ACQ code coverage
==============================

1 Measurement
=============

Line and branch coverage of the RTL is measured with Verilator, which runs
the same testbenches as the simulator. ``make coverage`` runs
``scripts/coverage.sh``, which builds one model for each testbench and build of
the test list, runs every listed test, merges the coverage of the runs that
passed and reports the result against the specification's targets.

The targets are given in the following table.

====================== ==============================
Measure                Required
====================== ==============================
Lines of the RTL       90 %
Branches of the RTL    90 %
Test-plan cover points Every point hit at least once
====================== ==============================

1.1 Builds and runs
-------------------

Each model is built with the following Verilator options, together with the
``-G`` parameters that the testbench takes from its build (``default`` or
``minimal``).

=============================== ==============================================
Option                          Purpose
=============================== ==============================================
``--binary --timing``           Testbench runs as written, with its own clock
``--assert``                    Bound checkers and assertions are active
``--coverage-line``             Line and branch points
``--coverage-user``             Cover properties and covergroup bins
``--x-initial unique``          Registers and memories start from random values
``-Wno-fatal``                  Testbench width warnings do not stop the build
=============================== ==============================================

Warnings are not fatal because the testbenches carry width warnings that
Verilator stops on by default. The RTL is judged by the lint target with
``-Wall``, and each model keeps its warnings in its build log.

Each test runs with ``+TEST=<name> +SEED=<seed> +verilator+seed+<seed>
+verilator+rand+reset+2`` and writes its own coverage file. A run passes when
the model exits with 0, prints the pass line of the test list and leaves a
coverage file. Only passing runs are merged, so a failing test adds no
coverage, and the target fails.

1.2 Counted points
------------------

Only files under ``rtl/`` are counted. The memory models in ``rtl/macros/``
stand in for the PDK's macros in simulation and are not part of the design.
Testbenches and bound checkers are not counted.

Verilator 5.052 writes two kinds of points for the RTL. A line point covers
a procedural block or a case item. A branch point covers one arm of an ``if``
(the implicit ``else`` included) or one arm of the ``?:`` operator. The
statements of an ``if`` or ``else`` arm lie in that arm's branch point and in
no line point.

A line is therefore a source line spanned by a line or a branch point, and it
is hit when any point that spans it was hit in any instance of any run. This
is the line count of the lcov export. Continuous assignments have no point of
their own, so a file of wiring shows few lines or none, although its ``?:``
arms are counted as branches. Code in a generate branch that no built model
elaborates has no points and is not counted.

A branch arm is a branch point or a case item. A case item has no branch
point and is counted from its line point (a case without ``default`` adds no
arm for the values that it does not name). The lcov export of
``verilator_coverage --write-info`` does carry ``BRDA`` records, but it writes
one for every point of a line that has more than one point, line blocks
included, so its branch totals are not used.

1.3 Cover points
----------------

The test plan's cover points are the ``cover property`` statements in the
bound checkers of ``dv/sva/`` and the bins of every covergroup in ``dv/``.
Their counts are read from the merged coverage file, because a covergroup's
``get_coverage()`` returns 0 in Verilator. Every cover point must be hit at
least once. A cover point that the test plan names in its tables but that is
not yet written as a cover property or a covergroup bin is not measured.

1.4 Verdict
-----------

``make coverage`` fails when a model does not build, a test fails, a design
file of the RTL list is in no built testbench, an exclusion matches nothing
(full run only),
the total line or branch coverage is below its target, or a cover point is
never hit. The report gives the figures per file and in total, the uncovered
lines and branch arms of each file and the count of every cover point.
``verilator_coverage --annotate`` writes annotated sources beside it.

The following table gives the settings of the target.

==================== ================================= =====================================
Variable             Default                           Use
==================== ================================= =====================================
``COVERAGE_TESTS``   empty, all listed tests           Patterns of TESTBENCH:TEST:SEED:BUILD
``COVERAGE_JOBS``    number of processors              Builds and runs in parallel
``COVERAGE_TIMEOUT`` 3600                              Seconds allowed for each run
``COVERAGE_DIR``     ``$(BUILD_DIR)/coverage``         Models, runs, merged data and report
==================== ================================= =====================================

A bare testbench name in ``COVERAGE_TESTS`` selects all of its tests, for
example ``make coverage COVERAGE_TESTS="mf fft:basic:*"``. A subset run
reports the files and cover points of its own testbenches only and is not a
sign-off figure. ``make print-tests`` lists the tests with their parameters.

2 Exclusions
============

Code is excluded only in ``dv/coverage_exclusions.txt``, never by pragmas in
the RTL, and the target fails when ``rtl/`` contains a coverage pragma. Each
line of the file holds the file, the lines and a reason. The lines are one
line (``120``), a range (``120-128``) or one branch arm of a line
(``120:else``, ``120:cond_then``, ``120:case``). A line or range removes the
line and branch points that start on it.

Code may be excluded when no test can reach it, for example a ``default`` arm
of a fully decoded case, or when Verilator cannot count it at run time, and
the reason must say why. Code that a test could reach is never excluded,
however hard the test would be to write. The report prints every exclusion
with the points that it removed. In a full run an exclusion that removes no
point fails the target, so that stale lines do not stay in the file.

The exclusions in force are given in the following table.

=========================== ======== ==================================================
File                        Lines    Reason
=========================== ======== ==================================================
rtl/ctrl/pa_job_stage.sv    45-50    ``field_mask`` is called only with a genvar, so
                                     each call is folded to a constant when the model
                                     is built and its case items never count. The
                                     ctrl_regs test checks every mask by reading each
                                     job word back after writing all ones.
=========================== ======== ==================================================

3 Results
=========

The figures below come from ``make coverage`` run on the full test list: the
42 runs of the unit testbenches (code, ctrl_regs, fft, frontend, mf, peak and
seq) and the 78 top-level runs of 26 tests in both builds. All 120 runs
passed, and every cover point was hit, 74 in all (the checkers' cover
properties and the testbench's covergroup bins). The figures are given per
RTL folder in the following table, after the exclusion of section 2.

================ ============= ========= ============= =========
Folder           Lines         %         Branch arms   %
================ ============= ========= ============= =========
rtl/code         114 / 114     100.0     48 / 48       100.0
rtl/ctrl         742 / 742     100.0     286 / 288     99.3
rtl/fft          155 / 155     100.0     49 / 49       100.0
rtl/frontend     307 / 307     100.0     126 / 126     100.0
rtl/mf           170 / 170     100.0     77 / 77       100.0
rtl/nc           91 / 91       100.0     32 / 32       100.0
rtl/peak         203 / 203     100.0     52 / 52       100.0
rtl/ram          3 / 3         100.0     2 / 2         100.0
Total            1785 / 1785   100.0     672 / 674     99.7
================ ============= ========= ============= =========

Two branch arms of ``rtl/ctrl/pa_seq_schedule.sv`` were never reached: the
implicit ``else`` of the ``at_boundary_q`` test of a waiting pass (line 299)
and the saturation of the doubled distance at ``DISTANCE_MAX`` (line 303). Both
need a waiting pass whose window load misses interval boundaries many times,
which needs intervals shorter than a window load.
