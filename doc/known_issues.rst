===========================
Pasilla known issues
===========================

1 Pasilla-ACQ open items
========================

The items below are open in the design as it stands. Each is a missed or
unmeasured target, a check that has not run, or a weakness found by a test, a
probe or by reasoning. None of them fails continuous integration. They are
listed in the following table.

==== ========================================== ============================================================
Item Subject                                    Status and reason
==== ========================================== ============================================================
1    Layout (``make pnr``)                      Run unit by unit, because the default build synthesizes to
                                                about 100,000 cells (``make synth``), past the 40,000 cells at which the
                                                flow must run at reduced size or unit by unit. Every unit
                                                of both builds meets its own sign-off (``doc/layout.rst``).
                                                pa_top has not been laid out as a whole, so the port
                                                budgets are not checked on the assembled block, nor is
                                                their assumption that the block's clock tree gives the
                                                flops on both sides of a port the insertion delay of the
                                                unit's own tree. The medians of the current layouts lie
                                                within 13.4 ps (fast corner) and 34.2 ps (slow corner) of
                                                the assumed figures, inside the range of 20 ps and 40 ps
                                                that the constraints allow for (``make pnr``). Where the
                                                tree builder places a tree depends on the order of the
                                                timing scenes of the layout steps (section 4 of the layout
                                                document), which moved the medians of pa_code and
                                                pa_trk_chanmem past their ranges in trials. The hold lost
                                                between the estimate and the extracted layout has not been
                                                measured again since each corner took its own port
                                                latencies.
2    Mutant M01                                 Waived. Inverting the delay-line write enable of the FIR
                                                changes the output only for ADC strobes less than five
                                                cycles apart, which the specification excludes, and no
                                                proof of that has been run.
3    Satellite position of the peak checks      Most top-level tests check the top peak against a satellite
                                                position (section 1.3 of the test plan) that lies half a
                                                hypothesis above the center of a band-limited peak, because
                                                a replica sample stands for the code phases from its own
                                                start up to the next sample. first_pass_held meets its
                                                one-hypothesis check with no margin (peak at 586, position
                                                587.0 in all three runs). strong_signal allows two
                                                hypotheses, because its clipped dumps flatten the peak over
                                                two (peak at 69, position 70.2 in all three runs).
                                                tiered_e1 and boc_side_peaks check against the whole part
                                                of the position.
4    Job start checks                           The testbench checks the START of every pass against limits
                                                of its own (section 1.3 of the test plan). After a job whose
                                                report was popped unread (the pop sweeps of collisions) only
                                                the earliest start of the next job is checked, because the
                                                testbench cannot see that job's last selection. A later pass
                                                that waits for its window alone, with an entry free, is
                                                checked only for starting at an interval boundary, and no
                                                test makes one.
5    Write-back of a partial's last sample      The sweep of a partial's last sample writes its sums back
                                                to the accumulator RAM as every sample sweep does, and the
                                                next partial's first sample never reads them. This costs
                                                write power only.
6    First-sweep property of the filter         The filter checker's property that a sweep adds onto zero
                                                exactly when no partial is open follows a shadow of the
                                                filter's own partial state, so it is not independent of the
                                                design. The model's comparison of every cell covers the
                                                outcome.
7    Constants shared with the design           The top-level testbench and its model import the design
                                                package for the saturation limits of the accumulator, the
                                                dump and the cells, the start of the resampler, the range
                                                limits of the job fields, the register addresses and the
                                                error codes, so a change of one of these in the package is
                                                followed by the model. Field positions are the
                                                testbench's own. Faults on copies of the RTL: CELL_MAX
                                                halved passed every top-level test and failed the FFT
                                                unit tests; OUT_SHIFT_MAX lowered by one and IRQ_STATUS
                                                moved to 0x20 passed every top-level test and failed
                                                only the register unit test; the RANGE error code changed
                                                from 2 to 9 passed all 158 tests of the block. The other
                                                shared limits and codes have not been tried.
==== ========================================== ============================================================

2 Pasilla-TRK open items
========================

The items below are open in release 1.0 of the tracker. Each is a missed
target, a check that has not run, or a weakness found by a test, a probe or
by reasoning. None of them fails continuous integration. They are listed in
the following table.

==== ========================================== ============================================================
Item Subject                                    Status and reason
==== ========================================== ============================================================
1    Standard-cell area after layout            Missed. The block synthesizes to 23,177 µm² of standard
                                                cells (``make synth``, limit 25,000 µm²), but its unit
                                                layouts, counted with 12 lanes and 3 channel memories, hold
                                                34,167 µm² with 41,523 hold buffers (``make pnr``). In an
                                                earlier set of layouts of the same flow (34,411 µm²),
                                                6,098 µm² were the buffers that the flow puts on every unit
                                                port and 3,629 µm² were 44,185 hold buffers, 32,998 of them
                                                on paths from or to a unit port. Both exist mostly because
                                                the block is laid out unit by unit. Three changes were
                                                made: a hold uncertainty of its own (20 ps, from 50 ps,
                                                with a repair margin of 30 ps, from 35 ps) gave
                                                37,138 µm², taking the hold uncertainty off the port
                                                paths, whose clock range already covers the insertion
                                                spread, gave 35,861 µm², and timing each corner's port
                                                paths against that corner's own latency range gave
                                                34,167 µm².
                                                Repairing input paths to a smaller margin, since they gain
                                                hold between the estimate and the extracted layout, and
                                                leaving the unit ports unbuffered have not been tried.
2    Layout of the assembled block              Each unit meets its own sign-off and is proved equal to its
                                                RTL (``doc/trk_layout.rst``), but pa_trk has not been laid
                                                out whole, so the port budgets and the assumed insertion
                                                delays are not checked on the assembled block. The
                                                schedule broadcast to twelve lanes and the wide buses of the
                                                channel memories are timed only at the unit ports.
3    Untimed cell arcs at the fast corner       The sign-off's timer skips the A-to-Y arcs of the XOR2 and
                                                XNOR2 cells of the fast-corner library (warning STA-1122 in
                                                every sign-off log of both blocks), so hold paths through
                                                those pins are not timed at the fast corner.
4    Combining gain figure                      The judged figure of ``make targets`` is the
                                                double-precision correlator's gain at 40 dB-Hz plus the
                                                difference between the design's gain and the correlator's
                                                on the same samples. The design's gain from its records
                                                alone has a spread of 0.3 to 0.4 dB at the trial size
                                                (L5 2.43 dB, E5a 3.09 dB, E1 2.79 dB, limit 2.5 dB), and
                                                a records-only figure with a spread below 0.1 dB would
                                                need about 20 times more intervals.
5    Closed-loop Doppler ramp                   The architecture gives no ramp rate. The closed-loop
                                                trial ramps at 100 Hz/s at L1/E1 and 74.7 Hz/s at L5/E5a
                                                from 10 ms to 40 ms. At 150 Hz/s one E1 channel reached a
                                                phase error of 37 degrees against the 45-degree lock
                                                criterion of the trial.
6    Counter wraps at the top level             The lane's unit test ``wraps`` runs channels across the
                                                wrap of the block number and of the sequence number, and the
                                                input proof starts the sample counter at any value. No
                                                top-level test runs the counter past 2^32, which would take
                                                about 2.1 x 10^10 cycles, and the lane test's channels use
                                                generator codes only, so no code RAM fetch crosses the wrap.
7    Mutants T11 and T15                        Waived in ``dv/trk/mutants/waivers.tsv``. The first sets
                                                the spare bits of the stored lane state and the second the
                                                current code word of an armed channel, and neither reaches
                                                a record or a port by reasoning. A whole-block miter of each
                                                against the unchanged RTL held in its base case, but its
                                                induction failed because the memories of the two copies are
                                                unrelated from a free start.
8    Repeated command stamps                    A STOP or COMMIT keeps its 4-bit stamp in its row, so the
                                                lane applies it again 17 to 24 blocks later and every 16
                                                blocks after that. This changes nothing, because applying
                                                the same command again leaves the channel as it was, but the
                                                stamp proof does not cover the lane's commit path, and the
                                                end of STOPPING in the controller compares 4-bit stamps,
                                                which relies on blocks finishing one after another. That
                                                order is asserted with whole block numbers in every test
                                                and is not proved. The stamp proof assumes that the
                                                filling block stays within one block of the next load's.
9    Forced write of the record FIFO            The forced write of a record's second half in its third
                                                cycle never changes the behaviour, because head reads never
                                                hold the RAM port three cycles in a row, and proof copies
                                                of the record FIFO without it still pass. It is kept as a
                                                guard, and no test can show that it matters.
10   Gate-level runs                            ``make gl`` runs the tracker's netlist with one seed, and
                                                its smoke test uses 2 of the 48 channels. The bound checkers
                                                do not run at gate level, because the netlist has no unit
                                                hierarchy.
11   Run time of continuous integration         Met. A clean-clone run of ``.ci/run`` held to two cores
                                                (``make -j2``) passed in 62 minutes with 7,384 s of CPU,
                                                against the aim of 80 minutes and the two hours after which
                                                CI stops, and on eight cores in 21 minutes with 9,911 s,
                                                against the aim of 30, with the mitigation front end's
                                                checks included (Pasilla tools, section 6). The target
                                                trials of those runs had their assertions off. With them
                                                on, a clean-clone run on eight cores passed in 21 minutes
                                                with 9,802 s of CPU, and held to two cores in 46 minutes
                                                with 5,557 s.
                                                The run of release 1.0 held to two cores was not run to
                                                the end.
12   Coverage runs left out                     The tracker's tests long_interval and acc_saturation
                                                simulate 13 million cycles each and are left out of the
                                                coverage runs (``COVERAGE_SKIP`` in ``dv/trk/tests.mk``),
                                                because under Verilator one of them alone took over half an
                                                hour. Both run in the simulator in every CI run. Their cover
                                                points are reached by long_commit (a commit of N = 32) and
                                                by the lane checker's cover of a saturated dump.
13   Checks after a reset                       The lane and combiner checkers resume one cycle later than
                                                the lane's own reset copy requires, because in a first try
                                                they fired on the edge where the copy rises. The input and
                                                channel memory checkers resume two cycles after every
                                                reset. reset_one_cycle aims its resets during code fetches
                                                at epoch boundaries found by trial, and its reset at a
                                                random cycle 200 to 1,040 cycles after a block's last
                                                strobe often meets no fetch request.
14   Constants shared with the design           The testbench writes out its own field positions, limits
                                                and saturation, but imports from the design package the
                                                output clamp, the strobe spacing, the error and interrupt
                                                codes, the record word indices and the register
                                                addresses. On copies of the RTL, a halved output clamp and
                                                a strobe spacing of 4 both failed top-level tests. A
                                                spacing of 6 has not been tried. The harness and its
                                                strobe rule would follow it, so the rate test's strobes
                                                five cycles apart would be ignored by the design and the
                                                model alike.
==== ========================================== ============================================================

3 Pasilla-MIT open items
========================

The mitigation front end is at version 0.1. The items below are its missed
targets, checks that have not run and weaknesses found by tests, trials or
reasoning. None of them fails continuous integration. They are listed in the
following table.

==== ========================================== ============================================================
Item Subject                                    Status and reason
==== ========================================== ============================================================
1    Standard-cell area                         Missed after two attempts. Synthesis gives 12,199 µm²
                                                against 10,000 µm² (``make synth``), first 13,382 µm² and
                                                then 12,131 µm² with the notch stage's multiplier operands
                                                registered and registers trimmed in every unit. The
                                                blanker's own copy of a waiting immediate load's settings
                                                added 69 µm². The eight
                                                notch stages take 8,686 µm², the blankers 1,095 µm², the
                                                requantizers 1,088 µm² and the control unit 1,315 µm²
                                                (``doc/mit_layout.rst``). Most of the registers hold what
                                                the specification keeps: settings in force, state, window
                                                figures, snapshots and 1,652 bits of staging and pending
                                                settings. A synthesis with clock gating gave 11,369 µm², and
                                                staging settings in a register-file macro would save about
                                                700 µm² but need an APPLY that copies over several cycles.
                                                Neither is adopted.
2    Setup slack with ideal clocks              Missed after two attempts. With its layout estimate the
                                                block meets 409.2 MHz at the slow corner by 6 ps, and with
                                                ideal clocks it misses by 224.8 ps (first 390.4 ps)
                                                (``make synth``). The ten worst paths end in the product
                                                registers of a notch stage's first multiplier, through its
                                                operand select and the step's rounding.
3    Pulses and a tone                          Missed. The pulses-and-tone trial loses 10.28 dB (spread
                                                1.31 dB) against 2.0 dB, and 17.11 dB bypassed
                                                (``make mit-targets``). The blanker sits ahead of the notch
                                                stages, and with the ADC gain set on the tone the adaptive
                                                threshold (four times a mean envelope of 196 to 219) lies
                                                above the largest envelope of the 10-bit ADC (767), so no
                                                pulse about 10 dB above the tone is detected and the block
                                                blanks no sample. Every trial uses the same settings, and a
                                                lower factor would blank noise in the other trials.
                                                ``scripts/mit_targets.py`` reports this figure as a known
                                                miss.
4    Change of s from 2 to 7                    ``mit:s_change:3`` fails and is listed in
                                                ``KNOWN_FAILURES``. A change of s from 2 to 7 on a locked
                                                stage gives 16 saturated outputs in the 64 samples after it
                                                (port 1) against 1 in the 256 before. The outputs equal the
                                                model's, so the specified rescale causes it. Changes among
                                                5, 6 and 7 leave at most one saturated output.
5    Stages in AUTO on one tone                 All four stages of a port in AUTO lock onto one tone on the
                                                same sample. Once the first applies its notch, about 30
                                                outputs saturate at the opposite sign before the others
                                                release (tone_dc_edge, samples 319 to 349, both ports). The
                                                model agrees.
6    Count of runs at the limit                 A blanking run that reaches L raises BLANK_LONG, but no
                                                register counts such runs, which the plan of the block
                                                asks for.
7    Proofs                                     The plan gives four invariants to be proved at small sizes
                                                (one output per input, 127 samples later; the blank rule;
                                                settings changed whole at the marked sample; the bound of
                                                abs(z)^2). They are concurrent assertions of the bound
                                                checkers in every test, and no proof of this block is in
                                                ``make formal``. A proof of the notch's bound module alone
                                                was undecided after 20 minutes. The bound rests on the
                                                argument of section 4.4 of the specification.
8    Small steps of the notch                   With STEP of 2 or less z does not settle on a tone, as
                                                section 4.3 of the specification notes.
9    Layout and gate level                      pa_mit has not been laid out and has no gate-level run, so
                                                its insertion delays in the constraints are an estimate
                                                (``syn/pa_top.sdc``) and no hold, routing or equivalence
                                                figure exists.
10   Blank-rule checker                         The checker of the blank rule takes the restarts of a
                                                load and of an enable from the blanker's own signal, so
                                                its check rests on that decision being right. The model's
                                                comparison of every output covers the decision.
11   Widths that no test reaches                The testbench and its model take their widths from the
                                                specification. Each width of the design package was
                                                narrowed by one bit on a copy of the RTL and run against
                                                the top-level tests, and six of these faults pass them.
                                                SAMPLE_COUNT shows its top bit only after 2^31 samples
                                                and SEQUENCE only after 16,384 windows (about 10 minutes
                                                of simulation at the smallest window), and no test runs
                                                that long. The input and output power figures cannot
                                                reach bit 47 in a window of at most 2^24 samples, so no
                                                register can show that narrowing. The notch stage's
                                                state F, its level L and its removed power REMOVED reach
                                                their top bits only at inputs beyond what a 10-bit ADC
                                                gives through the stages before, by the bounds of
                                                sections 4.2, 4.3 and 4.9 of the specification, which no
                                                proof or test backs.
==== ========================================== ============================================================
