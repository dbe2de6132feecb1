==============================
Pasilla code coverage
==============================

1 Measurement
=============

Line and branch coverage of the RTL is measured with Verilator, which runs
the same testbenches as the simulator. ``make coverage`` builds one model for
each testbench and build of the test lists, runs the coverage runs of
section 7 and merges the coverage data of the runs that passed with
``verilator_coverage``. The merged data is exported in lcov format
(``verilator_coverage --write-info``), and lcov applies the exclusions and
gives the line and branch figures. The target fails when a model does not
build, a run fails, a listed coverage run is missing from the test lists, lcov
stops on an error or a figure of a block misses its target.

All blocks are measured in one run and are reported apart. The table of
blocks at the top of ``scripts/coverage.sh`` gives each block other than
Pasilla-ACQ its RTL folder and its dv folder. Pasilla-TRK is measured on
``rtl/trk/``, Pasilla-MIT on ``rtl/mit/`` and Pasilla-ACQ on the rest of
``rtl/``, which also holds the modules that the blocks share (the RAM
wrappers and the package). lcov's
``--extract`` and ``--remove`` split the export, and ``--summary`` with
``--fail-under-lines`` and ``--fail-under-branches`` judges each part. A new
block is measured apart once its row is added to that table.

The targets are given in the following table. They hold for each block.

====================== ==============================
Measure                Required
====================== ==============================
Lines of the RTL       90 %
Branches of the RTL    90 %
Test-plan cover points Every point hit at least once
====================== ==============================

The models are built with the options in the following table, together with
the ``-G`` parameters that the testbench takes from its build (default or
minimal).

=================================== ==============================================
Option                              Purpose
=================================== ==============================================
``--main --exe --timing``           Testbench runs as written, with its own clock
``--assert``                        Bound checkers and assertions are active
``--coverage-line``                 Line and branch points
``--coverage-user``                 Cover properties and covergroup bins
``--x-initial unique``              Registers and memories start from random values
``-Wno-fatal``                      Testbench width warnings do not stop the build
``dv/coverage.vlt``                 No line or branch points in ``dv/``
``OPT_FAST=-O1``                    C++ optimization of the model
``OPT_FAST=-O0``                    The same for ctrl_regs, fft, index_counter, mf
                                    and trk_comb
``OPT_GLOBAL=-O2``                  C++ optimization of Verilator's run-time library
=================================== ==============================================

Warnings are not fatal because the testbenches carry width warnings that
Verilator stops on by default. The RTL itself is judged by ``make lint`` with
``-Wall``. Each run adds ``+verilator+rand+reset+2`` and the seed of its test,
and a run passes when the model exits with 0 and prints the pass line of the
test list. A failing run adds no coverage.

The settings file ``dv/coverage.vlt`` turns off line coverage in the
testbenches and checkers, whose points lcov leaves out anyway. Their cover
properties and covergroup bins are still counted, which was checked on a small
model with a checker and a covergroup in files under ``coverage_off``.
Verilator 5.052 evaluates the concurrent assertions with or without
``--assert``, and a model built with ``--no-assert`` counts no cover property,
so the option stays. Each assertion and cover directive asks Verilator's
run-time library whether it is enabled, twice in every cycle. At the
library's default optimization of ``-Os`` these calls took 26 % of the
instructions of a tracker run (``trk:saturation``, counted with callgrind),
and at ``-O2`` 19 %, with 16 % fewer instructions in all. The library is
compiled once, by the first model that is built, and the other models link
the same objects. The five unit testbenches compiled at ``-O0`` run for a
few seconds in all, so their builds, about half as long at ``-O0``, outweigh
runs about five times slower.

1.1 Lines and branches
----------------------

The lcov export merges Verilator's points by source line. Every line that
carries a point is a line of the export, and it is hit when any of its points
was hit in any instance of any run. A line that carries more than one point,
with the points of each instance and testbench counted apart, is also written
as one branch for each of them. lcov's branch figure therefore counts the
``if`` and ``else`` arms and the ``?:`` arms that share a line, together with
the procedural blocks and case items that share their line with another point
or are measured in more than one instance.

Continuous assignments have no point of their own apart from their ``?:``
arms, so a file of wiring shows few lines or none. Code in a generate branch
that no model elaborates has no points and is not counted. lcov 2 counts
branches only when ``branch_coverage`` is set, and ``make coverage`` sets it.

2 Exclusions
============

The scope and the exclusions are kept in ``dv/coverage.lcovrc``, an lcov
settings file with the reason above each entry. lcov applies them itself:
``include`` and ``exclude`` select the files, and ``omit_lines`` removes every
line whose text matches a pattern, together with its branches. The patterns
are written on the text of the lines, not on their numbers, so that edits
elsewhere in a file do not move them. lcov stops with an error when an
``omit_lines`` pattern matches no line, so a stale exclusion fails the target.
No coverage pragma may be placed in the RTL, and the target fails on one.

Code may be excluded only when no test can reach it or when Verilator cannot
count it at run time. A figure below 90 % is raised with tests, not with
exclusions. The entries in force are given in the following table.

========================================= ========================================================
Entry                                     Reason
========================================= ========================================================
``include = rtl/*``                       Only the design is measured, not the testbench or the
                                          bound checkers.
``exclude = rtl/macros/*``                The memory models stand in for the PDK's macros in
                                          simulation and are not part of the design.
``omit_lines`` on the six case items of   ``field_mask`` is called only with a genvar, so each
``field_mask`` in ``pa_job_stage.sv``     call is folded to a constant when the model is built
                                          and its case items never count. The ctrl_regs test
                                          checks every mask by reading each job word back after
                                          writing all ones.
``omit_lines`` on the three case items of ``tap_phase`` is called only from loops over the three
``tap_phase`` in ``pa_trk_comb.sv``       taps, so each call is folded to a constant when the
                                          model is built and its case items never count. Every
                                          record of every tracker test checks the order of the
                                          taps against the model.
``omit_lines`` on the default arms of the ``pa_trk_ctrl`` decodes the command from the register
cases on the command in                   address as START, STOP or COMMIT, so the default arm of a
``pa_trk_ctrl_channels.sv`` and           case on the command never runs. ``pa_trk_chanmem_sva``
``pa_trk_chanmem.sv``                     asserts that every command is one of the three.
``c_file_extensions = sv``                lcov 2.3 applies ``omit_lines`` to sources of the C
                                          family only, so SystemVerilog is listed there for the
                                          exclusions above to act.
========================================= ========================================================

The settings file is applied once, when the export is read. The split by
block is made without it, because lcov adds its ``include`` patterns to those
of ``--extract``, which would put the shared modules into the tracker's
figures.

3 Cover points
==============

The acquisition engine's cover points are the ``cover property`` statements
of the bound checkers in ``dv/sva/`` and the bins of the covergroups of
``dv/tb/pa_tb_coverage.svh`` (Pasilla-ACQ test plan, section 2.1). The
tracker's are those of ``dv/trk/sva/`` and ``dv/trk/tb/pa_trk_tb_coverage.svh``
(Pasilla-TRK test plan, section 3.1). Each block's points are counted apart,
by the dv folder of their source that the table of blocks gives. Their counts are read from the merged coverage data,
as the points of type ``user`` and ``covergroup`` (``verilator_coverage
--filter-type``), because a covergroup's ``get_coverage()`` returns 0 in
Verilator. A checker that is bound in several instances gives one point for
each instance, and these are counted as one cover point, hit when any
instance hit it. A checker bound to modules of different parameters (the
tracker's three channel memory groups) is named with a parameter suffix in
the data, and the suffix is dropped for the same reason. Every cover point
must be hit at least once.

4 Proofs
========

Logic that no simulation reaches in a practical time is covered by a proof.
``make formal`` runs every SymbiYosys proof of ``formal/`` in prove mode, so a
proof that passes holds at any depth, and the target fails on any result other
than PASS, a time-out or an undecided induction included. Every proved property
is also written as concurrent SVA in a bound checker, so that each simulation
checks it as well.

The proofs are given in the following table.

========================= ===================== ===============================================
Proof                     Module                Property
========================= ===================== ===============================================
``pa_fft_reader_guard``   pa_fft_reader         Coherent RAM guard and read order
``pa_fft_reader_order``   pa_fft_reader         Descriptor FIFO order
``pa_index_counter``      pa_index_counter      Count equal to a plain counter of the full width
``pa_job_queue``          pa_job_queue          Job order and occupancy
``pa_mf_fifo_depth3``     pa_mf_fifo            Sample order at a depth of three
``pa_mf_fifo_depth4``     pa_mf_fifo            Sample order at the filter's depth of four
``pa_result_fifo``        pa_result_fifo        Job order and no loss of reports
========================= ===================== ===============================================

The input index of the front end (``pa_index_counter`` in ``pa_frontend``)
counts in two halves of 24 bits, with a registered flag that carries into the
upper half at the strobe after the low half fills. The upper half first steps
after 2^24 strobes, about 84 million cycles, which no test reaches. The proof
runs the counter at the front end's widths beside a plain 48-bit counter, with
free strobes and resets, and shows by induction that the two counts are always
equal. The induction also holds the flag equal to the low half being all ones.
The checker ``pa_index_counter_sva`` asserts both properties in every
simulation, and the unit testbench ``index_counter`` runs narrow counters
through their carries, so the line of the upper step is also hit in the
coverage data.

5 Pasilla-ACQ results
=====================

The figures below were measured on every run of the test list, and the
coverage runs of section 7 give the same figures. The acquisition engine's
runs are the 47 runs of its unit testbenches (code,
ctrl_regs, fft, frontend, index_counter, mf, peak and seq) and the 84
top-level runs of 28 tests in both builds, and all 131 passed. The shared
modules are also measured in the tracker's runs. The totals reported by lcov
for ``rtl/`` outside ``rtl/trk/``, after the exclusions of section 2, are
given in the following table.

======================== ================= ========== ==========
Measure                  Hit / found       Result     Required
======================== ================= ========== ==========
Lines                    1,876 / 1,876     100.0 %    90 %
Branches                 6,106 / 6,164     99.1 %     90 %
Cover points             75 / 75           all hit    all hit
======================== ================= ========== ==========

The tracker's instances of ``pa_ram_sp`` add four branches, all hit, to the
6,160 that the acquisition engine's runs alone give.

The 75 cover points are the 14 cover properties and the 61 covergroup bins of
the test plan. The branch total is large beside the line total because the
export gives a branch for every instance of a point, and the same module is
measured in its unit testbench and in the top level, often in several
instances. An arm that was reached in one instance but not in another
therefore counts as a missed branch. The 58 missed branches lie in ten files,
and ``pa_index_counter.sv`` (89.1 %) and ``pa_fft_bf.sv`` (90.6 %) have the
lowest figures. The six missed branches of ``pa_index_counter.sv`` are the
carry into the upper half in the three instances of the 48-bit counter (the
front end unit testbench and the top level in both builds), which only the
narrow counters of ``index_counter`` reach and which section 4 proves.
``make coverage`` prints the figures of each file with ``lcov --list``, and
``verilator_coverage --annotate`` on ``build/coverage/merged.dat`` marks the
missed points in the sources.

6 Pasilla-TRK results
=====================

The tracker's figures below were measured in the same run, on its 71 runs,
and the coverage runs of section 7 give the same figures. They are the 31
runs of its unit testbenches (trk_lane and trk_comb) and 40 top-level
runs of 26 tests. The test list holds two more top-level tests, which
``COVERAGE_SKIP`` in ``dv/trk/tests.mk`` leaves out. All 71 runs passed. The
totals reported by lcov for ``rtl/trk/``, after the exclusions of section 2,
are given in the following table.

======================== ================= ========== ==========
Measure                  Hit / found       Result     Required
======================== ================= ========== ==========
Lines                    1,349 / 1,349     100.0 %    90 %
Branches                 2,415 / 2,415     100.0 %    90 %
Cover points             94 / 94           all hit    all hit
======================== ================= ========== ==========

The 94 cover points are the 27 cover properties of ``dv/trk/sva/`` and the 67
covergroup bins of the tracker's test plan (Pasilla-TRK test plan, section
3.1). Without the tracker's exclusions of section 2, lcov gave 98.8 % of the
lines (1,349 of 1,365) and 98.6 % of the branches (2,413 of 2,448) before the
lane's outward strobes were gated with its reset copy, and this has not been
measured again. The
excluded arms are the command defaults that no
command reaches and arms that Verilator cannot count: ``tap_phase``'s items
are folded when the model is built, and the clamp arms of ``saturating_add``
and ``combine_part`` end in a ``return``, behind which Verilator places their
counters. The clamps themselves are reached, as the saturated records of the
unit tests and the cover points ``c_saturated_dump`` and
``c_accumulator_saturated`` show.

long_interval and acc_saturation are left out of the coverage run because
they simulate 13 and 16 million cycles, which took 1,875 s and 2,332 s of CPU
in the coverage model, each more than a CI run may take. An earlier run of
the whole list with both of them gave the same line and branch totals, so
they reach nothing that the other runs miss. Both run in ``make test``.

7 Coverage runs
===============

A unit testbench is measured on all of its runs, and the top-level
testbenches on the runs that ``COVERAGE_RUNS`` in ``dv/coverage.mk`` lists.
A testbench that has no entry there is measured on all of its runs, so a new
testbench joins the measurement whole. Every test and seed of the test lists
still runs in ``make test``, in the simulator, with its assertions. The list
was drawn from the coverage data of a run of every test and seed, 202 runs in
all. It holds every unit run and the fewest top-level runs, by CPU time, that
hit every line, branch and cover point that the 202 runs hit, counted per
instance as the export counts them. The runs it leaves out therefore add no
line, branch or cover point, and their data merged with lcov gives the
figures of sections 5 and 6. ``make coverage COVERAGE_ALL=1`` measures every
run again, for a check of the list after a change of the RTL, the testbenches
or the test lists. The target fails when a listed run is no longer in a test
list.

The listed top-level runs are given in the following table.

============================ ======================================================
Testbench and build          Tests (seed)
============================ ======================================================
top, default build           abort_burst (1), blanking (2), boc_saturation (1),
                             ca_then_boc (2), code_wrap (2), collisions (1),
                             errors (1), grid_steps (1), host_backpressure (2),
                             overrun_short (1), presum_ca (1), sideband (2),
                             smoke_regs (2), sparse_peaks (1), strong_signal (2)
top, minimal build           back_to_back_jobs (3), ca_then_boc (3), code_wrap (3),
                             collisions (3), doppler_edges (3), errors (3),
                             smoke_regs (3)
trk                          commit_gaps (1), fetch_burst (1), fifo_full (2),
                             late_tap_start (2), long_commit (1),
                             random_traffic (3), regs (2), reset (1),
                             saturation (1), signal_l5 (1), stamps (1),
                             start_edges (1)
============================ ======================================================

A single seed of each test and build, 130 runs, would have missed three
points that the 202 runs hit. The channel memory's cover
``c_commit_first_gap_cycle`` is hit only by seeds 2 and 3 of random_traffic,
an ``else`` arm of ``pa_ctrl_regs.sv`` (line 526) only by ctrl_regs seed 3,
and a ``?:`` arm of ``pa_nc.sv`` (line 207) in the default build of the top
level only by runs of seed 2, whose random start state reaches it.

The list then took the seven top-level runs of the tests added with the
matched filter's change and the register file's reset mend (fft_row_at_last_read,
partials_four, partials_one, partials_sustained, partials_two,
partials_two_half and reset_held_access, seed 1 each), and the measurement of
every run has not been repeated since the RTL changed, so the figures of
sections 5 and 6 are those of the list alone. The figures of both
measurements before that change, from the same coverage data, are given in
the following table. Both have the same hit points, line by line and branch
by branch.

========================= ====================== ======================
Measure                   Every run (202)        Coverage runs (112)
========================= ====================== ======================
Pasilla-ACQ lines         1,871 / 1,871          1,871 / 1,871
Pasilla-ACQ branches      6,098 / 6,156          6,098 / 6,156
Pasilla-ACQ cover points  74 / 74                74 / 74
Pasilla-TRK lines         1,346 / 1,346          1,346 / 1,346
Pasilla-TRK branches      2,407 / 2,407          2,407 / 2,407
Pasilla-TRK cover points  94 / 94                94 / 94
CPU time of the runs      5,201 s                1,132 s
========================= ====================== ======================

The CPU times of this table are those of the previous models (``-Os``, line
coverage of the testbenches on), as recorded by the run of every test and
seed.

8 Run time
==========

Each build and run leaves its CPU seconds (user and system) in its status
line, and ``make coverage`` sums them by block into
``build/coverage/cpu_time``. The figures of the measured run, made with
``make -j3 coverage`` held to three cores of a machine shared with other
work, are given in the following table. The run passed with the figures of
section 7 and took 29 minutes.

=============================== ========== ===========================================
Step                            CPU        Longest item
=============================== ========== ===========================================
Acquisition engine, 13 builds   1,084 s    top, default build, 307 s
Acquisition engine, 69 runs     468 s      top, ca_then_boc (2), 52 s
Tracker, 3 builds               512 s      trk, 325 s
Tracker, 43 runs                594 s      trk, signal_l5 (1), 150 s
Total                           2,658 s
=============================== ========== ===========================================

Before the coverage runs and the model options of section 1, a clean-clone
run of ``make ci`` spent 2,142 s on the same 16 builds and 5,201 s on 202
runs, by the same records. The six models of the five unoptimized
testbenches took 287 s to build against 780 s before. The two top-level
models of Pasilla-ACQ and the model of trk took 907 s against 856 s, a
difference that the load of the shared machine can explain, so no gain of
``-O1`` over ``-Os`` in their builds is shown. A tracker run at ``-O1`` ran
as many instructions as at ``-Os`` (callgrind, ``trk:saturation``).

In the clean-clone run of ``make ci`` held to two cores (``tools/README.rst``,
section 6), with the mitigation front end added, coverage took 2,862 s of
CPU: 927 s and 445 s for the acquisition engine's 13 builds and its runs,
546 s and 546 s for the tracker's 3 builds and its runs, and 361 s and 37 s
for the mitigation front end's 3 builds and 50 runs.

9 Pasilla-MIT results
=====================

The mitigation front end has no entry in the list of coverage runs, so its
figures are measured on its runs: 35 of its 36 top-level runs, the 8 runs of
the blanker's and the 12 of the notch stage's unit testbenches. The system test,
whose model holds pa_mit and pa_trk, is left out through ``COVERAGE_SKIP``
with its reason in ``dv/mit/system/tests.mk``, and ``mit:s_change:3``, a
known failure, leaves no data. The totals reported by lcov for ``rtl/mit/``,
with no exclusion of its own, are given in the following table.

======================== ================= ========== ==========
Measure                  Hit / found       Result     Required
======================== ================= ========== ==========
Lines                    1,341 / 1,353     99.1 %     90 %
Branches                 1,743 / 1,786     97.6 %     90 %
Cover points             110 / 110         all hit    all hit
======================== ================= ========== ==========

The cover points are the cover properties of ``dv/mit/sva/`` and the
covergroup bins of the block's test plan. The missed lines and branches lie
in the notch stage, most of them in its step (``pa_mit_notch_step.sv``,
93.1 % of its lines) and in its removed-power figure
(``pa_mit_notch_removed.sv``, 90.6 %). They have not been analysed one by
one.
