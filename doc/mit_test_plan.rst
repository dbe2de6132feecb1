==============================
Pasilla-MIT test plan
==============================

1 Testbenches
=============

Pasilla-MIT is verified at two levels. The top-level testbench
(``dv/mit/tb``) drives ``pa_mit`` through its pins only and compares every
output strobe, output sample, blank flag, register read, pslverr and irq with
a transaction-level reference model written from the interface specification
alone. Two unit testbenches check the units whose arithmetic is hardest to
reach from the pins, against the model's own unit classes: the notch stage
(``dv/mit/unit/notch``) and the pulse blanker (``dv/mit/unit/blank``). Bound
checkers (``dv/mit/sva``) hold the invariants of every unit and run in every
test.

The testbenches are given in the following table.

=================== ============================= ==============================================
Testbench           Device under test             Reference
=================== ============================= ==============================================
``mit``             ``pa_mit``, pins only          Transaction-level model of sections 2 to 11
``mit_notch``       ``pa_mit_notch``               Notch stage class of the model (section 4)
``mit_blank``       ``pa_mit_blank``               Blanker class of the model (section 3)
``mit_system``      ``pa_mit`` driving ``pa_trk``  The tracker testbench's model, fed the
                                                   outputs of the block's model
=================== ============================= ==============================================

The top-level testbench starts the design from random register contents drawn
from the seed, and every test has a cycle watchdog. ``dv/mit/tb/README.rst``
describes its environment and checks.

1.1 Stimulus
------------

One strobe carries both ports. It comes every fifth cycle, at irregular gaps,
or with strobes one to four cycles after an accepted one mixed in, and it can
stop and resume. The directed tests take their ADC codes from a pattern of
Gaussian noise (8 LSB rms a component), complex tones and rectangular pulses,
each placed at a given sample count, so that a test can aim a pulse at the
sample that an APPLY marks or at the end of a window. A tone of 357.8 LSB
amplitude is 30 dB above that noise. The target trials take their codes from
the RF plant of ``dv/tb``, with GPS signals, tones, DME-like pulse pairs and
the 10-bit ADC.

1.2 Checks made in every test
-----------------------------

The following checks run in every top-level test:

* out_valid in every cycle, against the model;
* every output sample and blank flag of both ports, against the model;
* read data and pslverr of every APB transfer, against the model;
* irq in every cycle, against the model;
* out_valid low and no completed transfer while rst_n is low;
* the bound checkers of every unit.

A test that aims at a rule or a target of the specification also checks that
its stimulus reached it: a stage that must lock is read locked within 8,184
samples of the tone's onset, an expected event is read in IRQ_STATUS, and
GAIN reads its limit.

2 Tests
=======

The top-level tests are given in the following table. Each runs on seed 1,
``rate``, ``random_traffic`` and ``reset_one_cycle`` also on seed 2, and
``s_change`` also on seed 3.

=================== =================================================================
Test                Stimulus
=================== =================================================================
smoke               Both ports on noise through every unit with fixed-threshold
                    blanking and two pulses, two windows read
regs                Reset value of every register, read-back of every staging
                    register with random legal values and with every field at its
                    largest legal value, unnamed bits, writes to read-only
                    registers, a second reset in traffic
errors              Every refusal of section 10: addresses outside the map,
                    unused words of each page, WINDOW out of range, staging fields
                    out of range, APPLY while BUSY, IMMEDIATE while BUSY
apply_edges         APPLYs completing in the cycle of a strobe and in the cycle
                    before, normal and IMMEDIATE, each changing the gain, and
                    APPLYs marking the strobe that ends a window and the next
apply_busy          APPLYs refused through the whole BUSY time, staging while
                    BUSY, BUSY held while strobes pause
immediate_stopped   IMMEDIATE APPLY while strobes are stopped with an apply mark
                    in flight, then with an apply and a window mark in flight
immediate_pair      Two IMMEDIATE APPLYs of threshold 250 over threshold 150 on
                    port 0, zero except samples N - 1 to N + 1 of powers 10,000,
                    40,000 and 90,000: the first completes two or three cycles
                    before strobe N and the second in its cycle, or both one
                    strobe later, with port 0 enabled and disabled before them
immediate_and_apply An IMMEDIATE APPLY of B over A (threshold 150) on port 0 whose
                    sample n is N, then an APPLY of C completing in the cycle of
                    strobe N. C differs from B in the threshold (250 and 180), in
                    the port enable, or in both, and is staged between the two,
                    so the IMMEDIATE APPLY completes four to seven cycles before
                    strobe N. Port 0 is zero except samples N - 1 to N + 1 of
                    envelopes 100, 200 (511 where the enable changes) and 300
rate                Strobes 1 to 4 cycles after an accepted one, random spacing
                    with 20% early strobes, irregular spacing
reset               Reset with an apply and a window mark in flight, with a read
                    held over the reset, resets of 8, 1 and 20 cycles, a read in
                    the first cycle after each and every register read after it,
                    strobes in every cycle around a reset
reset_one_cycle     Resets of one cycle 100 to 400 cycles after an APPLY while
                    BUSY is set, at each copy cycle of a window and in the load
                    cycle of an IMMEDIATE APPLY, each with a read in the first
                    cycle after it, and IMMEDIATE APPLYs completing one and two
                    cycles before the output of a marked sample leaves
status_clear        IRQ_STATUS clears completing from two cycles before to two
                    cycles after the cycle that sets WINDOW, and the same for RATE
tone_dc_edge        A 30 dB tone at DC on port 0 and at the band edge on port 1
two_tones           Tones 50 kHz apart (+1.7 and +1.75 MHz) on port 0, tones at
                    30 and 24 dB (+1.7 and -0.6 MHz) on port 1, s = 7
tone_on_off         A 30 dB tone switched on and off, lock and release through
                    the hysteresis, LOCK events
tone_drift          Tones drifting by +100 and -100 kHz per ms, read locked for
                    40,920 samples after the lock
pulse_first         A pulse in the first sample after a port is enabled, by an
                    APPLY and by an IMMEDIATE APPLY, and after a re-enable with P = 0
pulse_window_end    Pulses across window ends and a window reached only by P, then
                    W changed up and down in mid-window
pulse_pair          Two pulses 150 samples apart under H = 200, and two 210 apart
pulse_long          A pulse of 400 samples at P = 127 and at P = 0 with H = 0
blank_whole_window  A pulse of 1,300 samples, and H = 4,095, each blanking a
                    whole window, BLANK_HIGH
run_limit           A 30 dB tone switched on under the adaptive threshold (MR-1)
run_limit_max       A 30 dB tone over a fixed threshold of 150 from sample 2,000
                    with stages OFF, L = 65,535 on port 0 and 32,768 on port 1,
                    irq from BLANK_LONG five cycles after the strobe of sample
                    2,000 + L - 1, then the tone stopped 200 samples after the
                    escape of port 0 and a pulse, about 68,300 samples
pulses_tone         Twelve 60-sample pulses on locked 30 dB tones at s = 5
blank_carry         Four 700-sample blanking windows on locked tones at s = 7
                    (MR-2)
z_bound             Strong tones with step shift 0 at s = 5 and s = 7, every
                    snapshot z of twelve windows within the bound (MR-3)
change_p_s          P and s changed three times on both running ports with a
                    locked stage and pulses
s_change            s changed on a locked stage, 7 to 5, 5 to 7, 7 to 2 and back,
                    on both ports (MR-7)
two_p               P = 0 and P = 60 on the two ports with common pulses, then P
                    changed on the running ports (MR-6)
snapshot_reads      Snapshot reads started in every cycle from 40 before a window
                    end to past its last copy (MR-4)
gain_limits         All-zero input on port 0 and a full-scale tone on port 1 with
                    the gain loop running, then swapped
random_traffic      Random settings, APPLYs and IMMEDIATE APPLYs, window sizes,
                    status clears, enables, reads, strobe spacing, pauses and
                    resets over noise, tones and pulses or uniform random codes,
                    30,000 samples
=================== =================================================================

The trials of the signal-to-noise targets (``trial_clean``, ``trial_tone``,
``trial_mixed`` and ``trial_pulses_tone``) run on the same testbench through
their own make target.

3 Corner cases
==============

The corner cases of the architecture and the design review are covered as the
following table gives.

============================================================ ==========================================
Corner case                                                  Test
============================================================ ==========================================
Tone at DC and at the band edge                              ``tone_dc_edge``
Two tones 50 kHz apart                                       ``two_tones``
Tone that appears and disappears, lock and release           ``tone_on_off``
Tone drifting by 100 kHz per ms, staying locked              ``tone_drift``
Pulse in the first sample after a port is enabled            ``pulse_first``
Pulse across a window end                                    ``pulse_window_end``
Two pulses closer than H, one window and one pulse count     ``pulse_pair``
Pulse longer than the delay line                             ``pulse_long``
Blanking run reaching L under a steady tone, then the tone   ``run_limit``
notched (MR-1)
Run limit at the top of its field, L = 65,535 (reached at    ``run_limit_max``
the saturation value of the run) and L = 32,768
Pulses and a tone, stage state carried through every         ``pulses_tone``, ``blank_carry``
blanking window (MR-2)
Blanking window covering a whole window                      ``blank_whole_window``
APPLY in the cycle of a strobe and in the cycle before       ``apply_edges``
APPLY refused while BUSY                                     ``apply_busy``, ``errors``
IMMEDIATE APPLY with strobes stopped and a mark in flight    ``immediate_stopped``
(MR-5)
Second IMMEDIATE APPLY in the cycle of the first one's       ``immediate_pair``
sample n
APPLY in the cycle of an IMMEDIATE APPLY's sample n          ``immediate_and_apply``
P and s changed on a running port with a locked stage        ``change_p_s``
Window end while the host reads snapshots, torn reads (MR-4) ``snapshot_reads``
Updates scaled back at the abs(z)^2 bound, s = 5 and 7       ``z_bound``
(MR-3)
Gain loop at both range limits                               ``gain_limits``
APPLY marking the strobe that ends a window                  ``apply_edges``
Status clear in the cycle an event sets the bit              ``status_clear``
Strobes less than five cycles apart in mid-traffic           ``rate``
Reset in mid-traffic, access in the first cycle after reset  ``reset``
Reset of one cycle while BUSY is set and during a window     ``reset_one_cycle``
IMMEDIATE APPLY one or two cycles before a marked output     ``reset_one_cycle``
Different P on the two ports with a common pulse (MR-6)      ``two_p``
s changed on a locked stage in both directions (MR-7)        ``s_change``
Start from random state                                      every test (``TB_DUT_mit``)
============================================================ ==========================================

3.1 Cover points
----------------

The covergroups of ``dv/mit/tb/pa_mit_tb_coverage.svh`` sit in the
testbench module and sample the pins in every cycle. Every bin must be hit
at least once over the merged runs of the test list. The cover points are
given in the following table.

======================= ==================================================================
Covergroup              Bins
======================= ==================================================================
``strobe``              Gap after the last accepted strobe: 1, 2, 3 and 4 cycles, 5,
                        6 to 64, more than 64; the first strobe after reset
``apply``               Each port, IMMEDIATE or not, refused or not, completed in the
                        cycle of a strobe, in the cycle before, with strobes stopped
                        or elsewhere, crossed with IMMEDIATE
``output``              Each port's output at -7, negative, 0, positive and +7, blank
                        flag set and clear on each port
``refusal``             Refusals of an address outside the map, an unused word, a
                        WINDOW out of range, a staging field out of range and an
                        APPLY while BUSY, by reads and writes
``status``              Every IRQ_STATUS bit read as set
``live``                LIVE_LOCK of each stage read locked and unlocked
``gain``                GAIN read at GAIN_MIN, inside the range and at GAIN_MAX
``sequence``            SEQUENCE read even and odd
``settings``            P of 0, 1 to 126 and 127, H of 0, 1 to 4,094 and 4,095,
                        fixed and adaptive threshold, run limit off and on
``notch``               Every stage mode, every s, FREEZE set and clear
``loop``                Gain loop in RUN, HOLD and SET
``reset``               Reset within D cycles of an output strobe, a setup phase in
                        the first cycle after reset
======================= ==================================================================

4 Running the tests
===================

A test runs as ``mit:TEST:SEED:default`` through the Makefile, for example
``make build/test/mit.smoke.1.default/status``. ``dv/mit/tests.mk`` lists
the tests. A run passes when the simulator exits with 0 and the log holds the
pass line.

5 Known failures
================

``mit:s_change:3:default`` fails and is listed in ``KNOWN_FAILURES``. The
rescale of f and of its power estimate keeps a locked stage's notch through
changes of s between 5, 6 and 7: on seeds 1 to 3 no such change left more
than one saturated output in the 64 samples after the marked sample. Changes
between 2 and 7 can leave a transient. On seed 3 a change from 2 to 7 gives
16 saturated outputs on port 1 in the 64 samples after it, against 1 in the
256 before it, and on seed 2 the changes from 7 to 2 and from 2 to 7 give 3.
The model gives the same outputs, so the transient follows from the specified
arithmetic. Its cause has not been analysed.
