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
1    Layout (``make pnr``)                      Not run on the design. The default build synthesizes to
                                                about 105,000 cells, past the 40,000 cells at which the
                                                flow must run at reduced size or unit by unit, and neither
                                                has been set up. The routed-netlist equivalence check, the
                                                gate-level test and the start from unknown values therefore
                                                have not run either, and a release still needs them.
2    Setup timing at 409.2 MHz                  Met only by the synthesis estimate of the layout (``make
                                                synth``: 15 ps of slack in the default build, 6 ps in the
                                                minimal one, after area recovery, which spends spare time
                                                on area). With ideal clocks and no buffering, the worst
                                                path misses by 314 ps in the default build and 1,210 ps in
                                                the minimal one, through the unbuffered fan-out of the
                                                filter's fold register to the window slices. The estimate
                                                assumes that the layout buffers it. Hold timing is not
                                                analysed before layout.
3    Descriptor FIFO depth                      The FIFO ahead of the FFT has 16 entries, although a proof
                                                (``make formal``) shows that it never holds more than 9. The
                                                seven spare entries of about 150 bits cost area.
4    Mutant M01                                 Waived. Inverting the delay-line write enable of the FIR
                                                changes the output only for ADC strobes less than five
                                                cycles apart, which the specification excludes, and no
                                                proof of that has been run.
5    Detection and implementation loss          Measured by ``make targets`` (40 trials, about 8 minutes on
                                                8 cores), which continuous integration does not run.
==== ========================================== ============================================================
