===========================
Pasilla-ACQ known issues
===========================

1 Open items
============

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
