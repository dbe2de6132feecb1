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
                                                about 103,000 cells (``make synth``), past the 40,000 cells at which the
                                                flow must run at reduced size or unit by unit. Every unit
                                                of both builds meets its own sign-off (``doc/layout.rst``).
                                                pa_top has not been laid out as a whole, so the port
                                                budgets are not checked on the assembled block, nor is
                                                their assumption that the block's clock tree gives the
                                                flops on both sides of a port the insertion delay of the
                                                unit's own tree. The medians of the current layouts lie
                                                within 17 ps (fast corner) and 35 ps (slow corner) of the
                                                assumed figures, inside the range of 20 ps and 40 ps that
                                                the constraints allow for (``make pnr``).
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
==== ========================================== ============================================================

2 Pasilla-TRK open items
========================

Pasilla-TRK is not released. Every unit is in RTL and runs at the top level,
and the items below are open. None of them fails continuous integration. They
are listed in the following table.

==== ========================================== ============================================================
Item Subject                                    Status and reason
==== ========================================== ============================================================
1    Layout (``make pnr``)                      Not run. The block synthesizes to 166,753 cells
                                                (``make synth``), past the 40,000 cells up to which the
                                                flow takes a block whole, so it will be laid out unit by
                                                unit as ``doc/trk_layout.rst`` describes. No hold timing,
                                                routed timing or equivalence of a routed netlist has been
                                                checked.
2    Coverage, proofs and gate-level runs       Not run for the tracker. ``make coverage`` measures the
                                                acquisition engine alone, ``make formal`` proves none of
                                                the tracker's invariants, which only bound checkers
                                                assert, and ``make gl`` does not take the tracker.
3    Combining gain figure                      The judged figure of ``make targets`` is the
                                                double-precision correlator's gain at 40 dB-Hz plus the
                                                difference between the design's gain and the correlator's
                                                on the same samples. The design's gain from its records
                                                alone has a spread of 0.3 to 0.4 dB at the trial size
                                                (L5 2.43 dB, E5a 3.09 dB, E1 2.79 dB, limit 2.5 dB), and
                                                a records-only figure with a spread below 0.1 dB would
                                                need about 20 times more intervals.
4    Closed-loop Doppler ramp                   The architecture gives no ramp rate. The closed-loop
                                                trial ramps at 100 Hz/s at L1/E1 and 74.7 Hz/s at L5/E5a
                                                from 10 ms to 40 ms. At 150 Hz/s one E1 channel reached a
                                                phase error of 37 degrees against the 45-degree lock
                                                criterion of the trial.
5    Counter wraps                              No test runs the sample counter past 2^32 or a sequence
                                                number past 2^16.
6    Mutants T11 and T15                        Waived in ``dv/trk/mutants/waivers.tsv``: the first sets
                                                the spare bits of the stored lane state and the second the
                                                current code word of an armed channel, and neither reaches
                                                a record or a port, but no proof of that has been run.
7    Missed start of a stopped channel          A STOP accepted before a missed start is detected leaves
                                                the channel IDLE with no MISSED interrupt, as section 5.3
                                                of the specification states, but no test makes that case.
8    Lane timing margin                         The worst path of the block runs in each lane from the
                                                code fraction through the carry of the code NCO and the
                                                interval end into the load of the words in force. It meets
                                                the clock with +59.6 ps (ideal clocks) and +50.8 ps (layout
                                                estimate), below the 150 ps that the design keeps in the
                                                estimate elsewhere (``make synth``). Splitting the NCO
                                                recurrences and taking the load strobe off the restore
                                                multiplexers did not reach it. Holding the words in two
                                                banks, so that the interval end flips one select bit,
                                                moved the worst path to the chip advance into the code
                                                generators at +37.0 ps (ideal) and +0.5 ps (estimate), so
                                                it was not kept. Computing the carry a cycle ahead has not
                                                been tried.
9    Run time of continuous integration         The whole test command took 44 minutes on a machine with
                                                eight cores, against 11 minutes before the tracker, so it
                                                exceeds the aim of half an hour. The closed-loop trial
                                                alone simulates 21 million cycles, because its target
                                                asks for 50 ms, and the E1 trial 10 million.
==== ========================================== ============================================================
