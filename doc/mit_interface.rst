======================================
Pasilla-MIT interface specification
======================================

1 Design
========

Pasilla-MIT is the interference mitigation front end of a dual-frequency
receiver. It sits between two ADC ports and the baseband blocks. It removes
pulsed interference by blanking and narrowband interference with adaptive
notch filters, and requantizes each port to the 4-bit complex samples that
Pasilla-ACQ and Pasilla-TRK take. Its outputs can drive the ADC ports of
either block directly.

Each port is one chain of units that passes one sample at a time: the pulse
blanker, four notch stages and the requantizer. The two chains have the same
structure and the same timing, and each has its own settings. A control unit
holds the register file, checks the strobe rate, counts samples, applies new
settings at a sample boundary, times the measurement windows and raises the
interrupt.

Every output sample is the input sample of the same port 127 accepted strobes
earlier, so both bands keep one time base whatever the settings. The delay
also gives the blanker room to blank samples ahead of a pulse.

Everything in this document is visible at the top-level ports. The timing of
every register value is given exactly, relative to the cycles in which
strobes are accepted, so that a model can predict any read in any cycle.

1.1 Notation
------------

Cycles are counted on the rising edge of clk. A signal or register "in cycle
``t``" is its value between the edge that starts cycle ``t`` and the edge that
ends it. An input is sampled at the end of its cycle, so a register loaded
from an input in cycle ``t`` holds the new value in cycle ``t + 1``.
``t_k`` is the cycle in which strobe number ``k`` is accepted. ``D`` is the
output delay, 27 cycles. ``x[h:l]`` are bits ``h`` down to ``l`` of ``x``.

2 Ports and timing
==================

2.1 Ports
---------

The block has one clock and one synchronous reset. The ports are listed in the
following table.

============== ===== ====== =======================================================
Port           Dir   Width  Description
============== ===== ====== =======================================================
clk            in    1      Clock, 409.2 MHz
rst_n          in    1      Synchronous reset, active low
adc_valid      in    1      Sample strobe of both ports
adc0_i         in    10     Port 0 in-phase sample, two's complement
adc0_q         in    10     Port 0 quadrature sample, two's complement
adc1_i         in    10     Port 1 in-phase sample, two's complement
adc1_q         in    10     Port 1 quadrature sample, two's complement
out_valid      out   1      Output strobe of both ports
out0_i         out   4      Port 0 in-phase output, -7 to +7
out0_q         out   4      Port 0 quadrature output, -7 to +7
out1_i         out   4      Port 1 in-phase output, -7 to +7
out1_q         out   4      Port 1 quadrature output, -7 to +7
out0_blank     out   1      Port 0 output is blanked
out1_blank     out   1      Port 1 output is blanked
psel           in    1      APB4 select
penable        in    1      APB4 enable
pwrite         in    1      APB4 write
paddr          in    16     APB4 byte address
pwdata         in    32     APB4 write data
pstrb          in    4      APB4 write strobes (ignored)
pprot          in    3      APB4 protection (ignored)
pready         out   1      APB4 ready
prdata         out   32     APB4 read data
pslverr        out   1      APB4 error
irq            out   1      Level interrupt, active high
============== ===== ====== =======================================================

All inputs are sampled and all outputs are driven on the rising edge of clk.
Both ports are sampled by one ADC clock, so one strobe carries a sample of
each port. The nominal rate is one strobe every fifth cycle (81.84 Msps).

2.2 Strobes and the sample counter
----------------------------------

A strobe in cycle ``t`` is accepted when rst_n is high in cycle ``t`` and no
strobe was accepted in cycles ``t - 4`` to ``t - 1``. The first strobe after
reset is always accepted. A strobe less than five cycles after the last
accepted one is ignored, its samples are dropped, and IRQ_STATUS.RATE is set
in cycle ``t + 1``. A strobe in a cycle with rst_n low is ignored and sets
nothing.

Accepted strobes are numbered from 0, the first after reset, modulo 2^32.
The sample counter ``SC(t)`` is the number of strobes accepted in cycles
before ``t``, so strobe ``k`` has ``SC(t_k) = k``. SAMPLE_COUNT holds
``SC(t)`` in cycle ``t``.

2.3 Output timing
-----------------

Every accepted strobe gives exactly one output strobe. Strobe ``k`` gives
out_valid high in cycle ``t_k + D`` and in no other cycle, so output strobes
are exactly as far apart as the accepted input strobes, and a rate check
behind the block never fires. The output of strobe ``k`` carries the samples
of both ports of strobe ``k - 127``, processed by the chain. D is the sum of
the unit latencies in the following table.

==================== ======= ==================================================
Stage                Cycles  Strobe ``k`` valid at the stage output
==================== ======= ==================================================
Input register       1       ``t_k + 1``
Pulse blanker        8       ``t_k + 9``
Notch stage ``j``    3 each  ``t_k + 12 + 3 j``, ``j`` from 0 to 3
Requantizer          5       ``t_k + 26``
Output register      1       ``t_k + 27``
==================== ======= ==================================================

The blanker takes sample ``k`` in cycle ``t_k + 1`` and holds it in its delay
line until strobe ``k + 127`` is accepted, so from the blanker output on, the
strobe ``k`` slot carries sample ``k - 127``. If strobes pause, the samples in
the delay line wait for the next strobes. The delay of 127 samples is the same
for both ports and for every setting.

In every cycle in which out_valid is low, the output samples and blank flags
are zero.

2.4 Empty samples
-----------------

A sample that the delay line never held is empty. After reset and after an
IMMEDIATE APPLY (section 6.3) the delay line reads as empty, so the next 127
outputs of the port carry empty samples. An empty sample leaves the block as
zero with its blank flag set, whether or not the port is enabled. It changes
no unit's state and adds nothing to any window figure, but it still carries
its window mark, so every unit copies and clears its figures as it passes
(section 7).

3 Pulse blanker
===============

3.1 Envelope and threshold
--------------------------

The blanker works on the raw 10-bit samples of its port. The envelope of a
sample with components ``I`` and ``Q`` is

``e = max(|I|, |Q|) + floor(min(|I|, |Q|) / 2)``

an unsigned value from 0 to 768. It is within 12% of the magnitude.

A sample is over the threshold when blanking is on (BLANK_CTRL.ENABLE) and

* ``e > THRESHOLD`` with ADAPTIVE clear, or
* ``e * 2^16 > FACTOR * M`` with ADAPTIVE set,

where ``M`` is the running mean of section 3.2 as it stands before the sample.
FACTOR has 4 fraction bits and ``M`` has 12, so the adaptive threshold is
``FACTOR / 16`` times the mean envelope. The compare is exact. With blanking
off no sample is over.

3.2 Running mean
----------------

The mean ``M`` is an unsigned 22-bit value with 12 fraction bits. On a sample
that adapts the mean (section 3.3),

``M' = M + floor((e * 2^12 - M) / 2^a)``

with ``a`` = MEAN_SHIFT from 0 to 12, in unbounded integers. The floor rounds
toward minus infinity. ``M`` then stays within 0 to ``768 * 2^12``, and
``a = 0`` sets the mean to the envelope. On every other sample ``M`` is
unchanged. The mean adapts whatever the threshold mode, so it is ready when
ADAPTIVE is set. Its start value is ``MEAN_START * 2^12``.

3.3 Over flags and the run limit
--------------------------------

The input side keeps four values besides the mean:

* ``G``, the gap, the number of samples since the last sample with its
  effective over flag set, from 1 to 4,096, where 4,096 stands for none
  within reach;
* ``R``, the run, from 0 to 65,535;
* ``X``, the escape flag;
* ``M``, the mean.

Their start values are ``G = 4096``, ``R = 0``, ``X = 0`` and
``M = MEAN_START * 2^12``. With ``c`` the result of section 3.1, ``h`` the
same compare against half the threshold (``2 e > THRESHOLD``, or
``e * 2^17 > FACTOR * M``, with blanking on), and ``H`` and ``L`` the HOLD and
RUN_LIMIT in force, a sample of an enabled port is taken in the following
steps.

1. If ``X = 1``, the sample is in an escape. Its effective over flag ``v`` is
   0, it adapts the mean, ``R' = 0`` and ``X' = h``. The escape ends with
   the first sample whose envelope is at most half the threshold, which
   still adapts the mean.
2. Otherwise the sample is inside the input side's blanking window when
   ``w = c or (G <= H)``, and ``R1 = min(R + 1, 65535)`` if ``w`` is set,
   else ``R1 = 0``.
3. If ``X = 0``, ``L > 0`` and ``R1 >= L``, the run has reached its limit. An
   escape starts with this sample: ``v = 0``, the sample adapts the mean,
   ``R' = 0``, ``X' = h``, and the BLANK_LONG event of the port is raised.
4. Otherwise ``v = c``, ``R' = R1`` and ``X' = 0``. The sample adapts the
   mean when ``c = 0`` and ``G > H``, that is when it is neither over nor
   within H samples after a sample with its effective over flag set.
5. ``G' = 1`` if ``v = 1``, else ``G' = min(G + 1, 4096)``.

``L = 0`` disables the limit. Under a steady tone or after an RF gain step
every sample is over, so the run reaches L, the effective over flags are
cleared, and the mean rises until half the threshold reaches the envelope. The
escape ends at half the threshold, and not at the threshold itself, because
a mean that had just reached the envelope would let its ripple start a new
run at once. The sample that reaches L raises BLANK_LONG whether or not it is
itself over.

A sample of a disabled port has ``v = 0``, changes none of the four values
and raises no event. The input side holds its start values while the port is
disabled.

3.4 Blank rule and output
-------------------------

The blanker delays its port by exactly 127 samples. Output sample ``j`` is
blanked when the effective over flag ``v`` is set for any input sample ``i``
with ``j - H_j <= i <= j + P_j``, where ``P_j`` and ``H_j`` are the PRE and
HOLD in force for sample ``j``. The flags of samples that entered before the
port was last enabled, and before the last IMMEDIATE APPLY, count as 0 for
every later sample. Any P or H change takes effect at its marked sample, with
no flush.

The output samples are given in the following table, in the stream format of
16 bits with 4 fraction bits.

======================================= ============== ======= =======
Output sample ``j``                     I and Q        Blank   Empty
======================================= ============== ======= =======
Empty (section 2.4)                     0              1       1
Port disabled for sample ``j``          0              0       0
Blanked                                 0              1       0
Otherwise                               ``16 I``,      0       0
                                        ``16 Q``
======================================= ============== ======= =======

The apply mark and the window mark of sample ``j`` leave with it. An empty
sample keeps its window mark, and its apply mark is dropped.

3.5 Loading settings
--------------------

The input side takes ENABLE, the blanking ENABLE, ADAPTIVE, MEAN_SHIFT,
THRESHOLD, FACTOR, MEAN_START, HOLD and RUN_LIMIT. It loads them as a marked
sample enters, and that sample is the first decided with them. The output
side takes ENABLE, PRE and HOLD. It loads them as the marked sample leaves
the delay line, and that sample is the first output with them. Both sides
keep their own copy of HOLD, since the input side uses it for the mean and the
run and the output side for the blank rule.

A load changes the state of each side as follows:

* a load with ENABLE clear, a load that enables a disabled port and the load
  of an IMMEDIATE APPLY set the input side to its start values before the
  first sample with the new settings (what they mean for the output side is
  given by the blank rule of section 3.4 and by PULSES in section 3.6);
* any other load keeps the mean, gap, run and escape flag, so a change of
  threshold, factor, H or L acts on a running port without a transient.

An IMMEDIATE APPLY loads the output side at once, and the input side at
sample ``n``. When an APPLY marks sample ``n`` of an IMMEDIATE APPLY, sample
``n`` is decided with the APPLY's settings, from their start values.

3.6 Window figures
------------------

The blanker keeps the window figures given in the following table. Each is
counted only on samples that are not empty and whose port is enabled.

=========== ====== ======= ==================================================
Figure      Bits   Side    Contribution of a sample
=========== ====== ======= ==================================================
OVER        32     Input   1 if its effective over flag ``v`` is set
FULL_SCALE  32     Input   1 if ``I`` or ``Q`` is -512 or +511
IN_POWER    48     Input   ``I^2 + Q^2`` of the 10-bit input
BLANKED     32     Output  1 if it is output blanked
PULSES      32     Output  1 if it is output blanked and the previous output
                           sample of the port was not
=========== ====== ======= ==================================================

For PULSES, the previous output sample counts as not blanked after a load
that enables the port and after an IMMEDIATE APPLY, and an empty or disabled
sample counts as not blanked. Two pulses closer than H therefore give one
window and one pulse. A window holds at most 2^24 samples, so no figure
wraps or saturates.

Each side copies its own figures into the snapshot as the window-marked sample
passes it, with that sample's contribution included, and clears them. The
input side copies as the marked sample enters and the output side as it
leaves, in the cycles that section 7.2 gives.

3.7 Timing
----------

The blanker takes strobe ``k`` in cycle ``t_k + 1`` and outputs in cycle
``t_k + 9`` the sample of strobe ``k - 127``. A run that reaches L on sample
``k`` does so in cycle ``u = t_k + 4``. The input figures of a window ending
at strobe ``c`` are copied in cycle ``t_c + 8``, so the snapshot holds them
from ``t_c + 9``, and the output figures in cycle ``t' + 8``, with
``t' = t_(c+127)``.

For an IMMEDIATE APPLY completed in cycle ``c``, the blanker takes its load
in cycle ``c + 1``. Every sample that reached the blanker in cycle ``c + 1``
or earlier and leaves it in cycle ``c + 2`` or later leaves as empty and adds
nothing to the output figures. Sample ``n``, which reaches the blanker in
cycle ``c + 2`` or later, is the first sample decided with the new settings.
A sample already inside the blanker finishes its input-side decisions with
the old settings, and its input figures still count, but its effect on the
mean, gap, run and escape flag is replaced by the start values at sample
``n``.

4 Notch stages
==============

4.1 Filter
----------

Each notch stage is a complex first-order adaptive notch filter. With ``x``
the stage input, ``f`` its state, ``z`` its complex zero and
``k = 1 - 2^-s`` the pole contraction,

``q[n] = z[n] f[n-1]``, ``f[n] = x[n] + q[n] - 2^-s q[n]``, ``y[n] = x[n] - 2^-s q[n]``

so the stage has a zero at ``z`` and a pole at ``k z``. The pole shift ``s``
is POLE, from 2 to 7. ``q[n]`` needs only ``z[n]`` and ``f[n-1]``, so the
stage computes it before ``x[n]`` arrives.

The stage works on the integers given in the following table. ``X``, ``Y``,
``F`` and ``Q`` count units of 2^-4 ADC LSB, the stream format, and each
complex value has a real part (r) and an imaginary part (i) of the width
given.

=========== ========== ========= ====================================================
Integer     Bits       Fraction  Meaning
=========== ========== ========= ====================================================
``X``       16 signed  4         Input sample
``Y``       16 signed  4         Filter output ``y``
``F``       24 signed  4         State ``f``
``Q``       24 signed  4         Prediction ``q``
``Z``       26 signed  24        ``z`` inside the stage
``ZH``      17 signed  16        ``z`` as used in ``q`` and seen by the host
``L``       29         5         Level of ``f``
``M``       23         23        Mean of ``abs(z)^2``
``R``       48 signed  8         Removed power, in units of 2^-8 ADC LSB^2
=========== ========== ========= ====================================================

In this section all arithmetic is on integers of unbounded width.
``floor(a / 2^b)`` rounds toward minus infinity, and ``shift(a, d)`` is
``a * 2^d`` for ``d >= 0`` and ``floor(a / 2^-d)`` for ``d < 0``. ``ZH`` is
``floor(Z / 2^8)``, the 17 upper bits of each part of ``Z``.

A stage runs while its port is enabled and its MODE is not OFF, in the
settings in force for the sample. Samples are counted at each stage, and an
empty sample is skipped: it changes nothing, so the next sample sees the
state that the sample before it left. The steps below apply to every sample
of a running stage that is not empty.

4.2 Prediction and output
-------------------------

For sample ``n`` the stage holds ``Q = Q[n]`` and computes

1. ``QS = floor((Q + 2^(s-1)) / 2^s)``, that is ``2^-s q`` rounded to nearest
   with halves up;
2. for a sample that is not blanked, ``F[n] = X + Q - QS`` and
   ``Y = sat(X - QS)``, where ``sat`` clamps each part to -32,767 to +32,767;
3. for a blanked sample, ``F[n] = Q`` and ``Y = 0``. The stage takes its own
   prediction ``2^-s q`` as input, so the state carries the tone through a
   blanking window;
4. the prediction of the next sample, with ``ZH = ZH[n+1]``:

   ``Q_r[n+1] = floor((ZH_r F_r[n] - ZH_i F_i[n] + 2^15) / 2^16)``

   ``Q_i[n+1] = floor((ZH_r F_i[n] + ZH_i F_r[n] + 2^15) / 2^16)``

``F`` and ``Q`` need no saturation. Each step adds at most about 1.5 units
of rounding, and ``abs(ZH) < 1``, so
``abs(F) <= 2^s (abs(X) + 2) < 2^7 * 46,343 < 2^23`` at every sample, blanked
samples included. ``F`` holds a full-scale tone at s = 7.

4.3 Adaptation
--------------

The stage adapts ``z`` to minimize the output power by a normalized gradient
step. The step of sample ``n`` is ``DZ[n]``, and it is added two samples later
(update delay d = 2):

``Z[n+3] = bound(Z[n+2] + DZ[n])``

with ``bound`` as in section 4.4. This is the update
``z[n+1] = z[n] + 2^-(m+2e) y[n-2] conj(f[n-3])``, in which ``2^e`` follows
the magnitude of ``f``, so ``2^2e`` stands for its power and no divide is
needed.

The level of ``f`` is a running mean of an envelope of ``F``. For a sample
that is not blanked, with ``A = |F_r| + |F_i|`` of the new ``F[n]``,

``L' = L - floor(L / 32) + A``

so ``floor(L / 32)`` follows the envelope with a time constant of 32 samples.
A blanked sample leaves ``L`` unchanged. The step of sample ``n`` is then
computed from ``L``, ``F[n-1]`` and ``Y`` as follows, with ``L`` as it stood
before sample ``n`` and ``m`` = STEP, 0 to 15:

1. ``e`` is the position of the leading one of ``floor(L / 32)``, and 6 when
   that is below 64, so ``e`` is 6 to 23. The floor of 6 keeps the step small
   on a port with almost no signal;
2. ``N = F[n-1]`` normalized: each part is
   ``shift(F_part[n-1], 8 - e)`` clamped to -2,047 to +2,047, 12 bits with
   8 fraction bits;
3. ``G = Y conj(N)``: ``G_r = Y_r N_r + Y_i N_i`` and
   ``G_i = Y_i N_r - Y_r N_i``;
4. with ``t = 16 - m - e``, each part of ``DZ[n]`` is ``G_part * 2^t`` for
   ``t >= 0`` and ``floor((G_part + 2^(-t-1)) / 2^-t)`` for ``t < 0``,
   clamped to -(2^25 - 1) to 2^25 - 1.

``DZ[n]`` is zero when sample ``n`` is blanked, when it carries an apply
mark, and when FREEZE is set. With ``abs(f)^2`` close to ``2^2e``, the step is
``2^-m y conj(f) / abs(f)^2``. The loop responds through ``f`` as well as
through ``2^-s q``, so a small STEP makes ``z`` jump about the tone instead of
settling on it.

4.4 Bound of z
--------------

``abs(ZH)^2`` never exceeds ``B = 1 - 2^-16``, the weight of the last fraction
bit of ``z``, so the pole stays inside the unit circle and the notch depth at
the tone is not capped. An update that would exceed the bound is scaled back
radially, never discarded, so its frequency part still acts.

``bound(W)`` of a candidate ``W = Z + DZ`` is computed as follows:

1. each part of ``W`` is clamped to -(2^24 - 2^8) to 2^24 - 1, so each part
   of ``WH = floor(W / 2^8)`` lies in -65,535 to +65,535;
2. ``S = WH_r^2 + WH_i^2``, with 32 fraction bits. If
   ``S <= 2^32 - 2^16``, the result is ``W``;
3. otherwise ``delta = S - (2^32 - 2^16)``, ``p`` is the position of its
   leading one, ``k = max(31 - p, 1)`` and ``c = 1 - 2^-k``. Each part of
   ``WH`` is multiplied by ``c`` and rounded toward zero, that is
   ``WH - ceil(WH / 2^k)`` for ``WH >= 0`` and ``WH - floor(WH / 2^k)`` for
   ``WH < 0``. The result is that value times 2^8, with the 8 lower bits of
   ``Z`` clear.

The rule keeps the bound. Rounding toward zero shrinks each part, so the
result has ``abs(ZH)^2 <= c^2 S``. For ``k = 31 - p``, ``2^-k >= delta`` gives
``c <= 1 - delta`` and ``c^2 S <= (1 - delta)^2 (B + delta)``, which is at
most ``B`` for ``B >= 1/2`` and ``0 <= delta < 1``, since its derivative in
``delta``, ``(1 - delta)(1 - 2B - 3 delta)``, is never positive there. For
``k = 1``, ``c^2 S < 2 / 4 <= B``. A scaled update ends inside the bound by
about ``delta``, and a far one is halved, so its angle is kept.

4.5 Lock detection
------------------

The stage decides that it has locked onto a tone from a running mean of
``abs(z)^2``. In the frame of every sample of a running stage that is not
empty, blanked samples and FREEZE included, with ``S`` the value of step 2 of
section 4.4 for the candidate of ``Z[n+2]``,

``v = min(floor(S / 2^16), 65,535)``, ``M' = M - floor(M / 128) + v``

and the mean is ``floor(M / 128)``, 16 bits with 16 fraction bits. The lock
state then follows LOCK_ON and LOCK_OFF of the settings in force:

* an unlocked stage locks when the new mean is at least LOCK_ON;
* a locked stage releases when the new mean is below LOCK_OFF.

Every change of the lock state is an event (lock_changed), including a
release by an APPLY or a load.

4.6 Modes and output
--------------------

The output of a stage is given in the following table. Its blank, empty and
window flags are those of its input, and its apply flag as well unless the
sample is emptied by a load (section 4.8).

=================================== ==================================================
Sample or mode                      Output I and Q
=================================== ==================================================
Empty                               0
Port disabled                       0
Blanked                             0
OFF                                 ``X``, and the state holds its start values
MONITOR                             ``X``, and the stage adapts
AUTO                                ``Y`` while locked, otherwise ``X``
ON                                  ``Y``
=================================== ==================================================

FREEZE stops adaptation in every mode, so the host can set a fixed notch at
a known spur through the start z. AUTO takes the lock state that the stage
holds in cycle ``u' + 3``, where ``u'`` is the cycle in which the previous
sample entered the stage, empty or not, and the clear state for the first
sample after reset. This is the lock state after the frame of the sample
before that one. The next stage always takes this
stage's output, so in AUTO a stage that locked onto the tone of an earlier
stage releases it once the earlier stage applies its notch.

4.7 Settings and start values
-----------------------------

A stage takes ENABLE, MODE, FREEZE, POLE, STEP, LOCK_ON, LOCK_OFF and the start
z. It loads them as the sample with the apply mark enters it, and that sample
is the first processed with them. The start values are ``F = 0``, ``Q = 0``,
``L = 0``, ``M = 0``, ``DZ = 0``, the lock state clear and
``Z = bound(z_start)``, with ``z_start`` the start z times 2^8. A stage holds
them while it does not run, so LIVE_Z shows the bounded start z of the
settings in force.

The load of the marked sample ``n`` acts in one of three ways, with
"before" meaning the settings in force for sample ``n - 1``. Each case is
given in the following table.

=============== ====================== ===============================================
Case            Condition              Effect at sample ``n``
=============== ====================== ===============================================
Stop            Not running after      Start values from sample ``n`` on, with
                                       ``Z[n+2] = bound(z_start)``. A locked stage
                                       releases
Start           Running after, not     ``F[n-1] = 0``, ``Q[n] = 0``, ``L = 0``,
                running before         ``M = 0``, ``Q[n+1] = 0`` and
                                       ``Z[n+2] = bound(z_start)``
Carry on        Running before and     With ``d = s_new - s_old``, ``Q[n]`` becomes
                after                  ``shift(Q[n], d)`` and ``L`` becomes
                                       ``shift(L, d)`` before the sample's own update.
                                       ``Z[n+2] = bound(z_start)`` if FREEZE is set
                                       after, otherwise ``z`` carries on
=============== ====================== ===============================================

The rescale in "Carry on" scales ``f[n-1]`` by the change of ``s`` and the
power of ``f`` by twice that, so a locked stage keeps its notch through a
change of POLE without a transient. Since ``abs(F)`` is within
``2^s (abs(X) + 2)`` before the change, the scaled values need no clamp. A
start clears the prediction of two samples because ``Z[n+1]`` was computed
before the mark arrived. In every case ``DZ[n] = 0``, while ``DZ[n-2]`` and
``DZ[n-1]`` are added as usual unless ``Z`` is loaded.

4.8 Load of an IMMEDIATE APPLY
------------------------------

The load strobe of an IMMEDIATE APPLY in cycle ``c`` sets the settings in
force to the pending ones and every state value to its start value at the end
of the cycle. ``Z`` holds ``bound(z_start)`` from cycle ``c + 4``, and the
old ``Z`` until then. A second load in cycles ``c + 1`` to ``c + 3`` takes
over, so ``Z`` keeps its old value until the fourth cycle after the second
load. A lock state that was set clears in cycle ``c + 1``,
with lock_changed high in that cycle.

A sample that entered the stage in cycles ``c - 2`` to ``c`` leaves it empty,
as zero with its blank and empty flags set, its apply flag clear and its
window flag kept, and adds nothing to REMOVED. A sample that entered in cycle
``c - 3`` or earlier has left the stage. Its updates of the state that would
be visible in cycle ``c + 1`` or later are dropped, since the load's start
values take their place, but its contribution to REMOVED is added as usual.
The window copy of any of these samples is still made in its cycle
``u + 7``, from the values that the stage holds in cycle ``u + 8`` (for a
copy in cycle ``c`` or later, the start values, with ``Z`` as given
above).

4.9 Window figures
------------------

The stage keeps the window figures given in the following table.

=========== ============= ===================================================
Figure      Bits          Value copied as the window-marked sample passes
=========== ============= ===================================================
Z           2 x 18        ``ZH`` that the stage holds in cycle ``u + 8``,
                          after the frame of the marked sample, each part
                          sign-extended
Z_MEAN      16            ``floor(M / 128)`` held in cycle ``u + 8``
LOCKED      1             The lock state held in cycle ``u + 8``
REMOVED     48 signed     Power removed over the window, in ADC LSB^2
=========== ============= ===================================================

REMOVED adds ``D_r S_r + D_i S_i`` for every sample of a running stage that
is neither empty nor blanked, the marked sample included, with
``D = floor((X - Y + 8) / 16)`` and ``S = floor((X + Y + 8) / 16)`` for each
part. ``Y`` is the filter output of section 4.2 whatever the mode, so MONITOR
shows what the notch would remove. ``D`` and ``S`` are ``X - Y`` and
``X + Y`` rounded to whole ADC steps, so REMOVED counts ADC LSB^2 and is close
to the sum of ``abs(x)^2 - abs(y)^2``. The sum is clamped to -(2^47 - 1) to
2^47 - 1 after every sample, and it restarts from zero after the marked
sample. An empty marked sample adds nothing, but its copy is made.

4.10 Timing
-----------

The sample of strobe ``k`` enters stage ``j`` in cycle ``u = t_k + 9 + 3 j``
and leaves it in cycle ``u + 3``. The stage computes the prediction, the step,
the bound and the mean of a sample in the five cycles after it leaves, its
frame. The host-visible values change in the cycles given in the following
table.

=============================== =============================================
Value                           Holds the new value from cycle
=============================== =============================================
Output sample                   ``u + 3``
LIVE_Z (``ZH[n+2]``)            ``u + 8``
LIVE_LOCK                       ``u + 8``, with lock_changed high in ``u + 8``
Z, Z_MEAN, LOCKED, REMOVED      ``u + 8``, for a window-marked sample
=============================== =============================================

Strobes at least five cycles apart leave every frame done before the next
sample's frame starts. If strobes pause, the frame of the last sample still
completes in its cycles, and a step waits in ``DZ`` for the next sample.
For stage ``j`` and a window ending at strobe ``c``, the copies are made in
cycle ``t' + 16 + 3 j`` and held from ``t' + 17 + 3 j``, with
``t' = t_(c+127)``.

5 Requantizer and gain loop
===========================

5.1 Gain
--------

The gain ``g`` is a signed 13-bit value in octaves with 8 fraction bits, from
-2,048 (2^-8) to 1,023 (just under 2^4), in steps of 1/256 octave (0.024 dB).
It is applied as a linear factor taken from a table. With
``o = floor(g / 256)``, from -8 to 3, and ``f = g - 256 o``, from 0 to 255,
the factor is ``2^o * m_f / 2^15``, where

``m_f = floor(2^15 * 2^(f / 256) + 1/2)``

is an unsigned 16-bit value from 32,768 (``f = 0``) to 65,359 (``f = 255``).
No entry lies within 10^-6 of a rounding tie, so double precision gives the
same table.

5.2 Scaling, rounding and saturation
------------------------------------

Each component ``x`` of the input sample (16 bits with 4 fraction bits, as
the last notch stage outputs it) is scaled and rounded in unbounded integers
as follows:

1. ``p = x * m_f``;
2. ``a = floor(|p| / 2^(15 - o))``, the magnitude of the scaled component in
   units of 1/16 of an output step, truncated;
3. ``r = floor((a + 8) / 16)``, the magnitude rounded to the nearest step,
   with halves away from zero;
4. the output is ``min(r, 7)`` with the sign of ``x``, and 0 when ``r = 0``.

The rounding and the saturation are symmetric, so the output is unbiased and
never -8. A component saturates when ``r > 7``.

The output samples are given in the following table.

==================================== =============== ======= =======
Input sample                         I and Q         Blank   Empty
==================================== =============== ======= =======
Empty                                0               1       1
Port disabled for the sample         0               0       0
Blanked                              0               1       0
Otherwise                            rounded and     0       0
                                     saturated
==================================== =============== ======= =======

The apply mark and the window mark leave with the sample, and an empty sample
drops its apply mark.

5.3 Gain loop
-------------

In RUN mode the loop counts the samples that are neither empty nor blanked.
Each adds ``min(a_I, 4095) + min(a_Q, 4095)`` to a sum ``S``, with ``a`` from
section 5.2 before saturation. The sample that brings the count to ``2^G``,
with ``G`` = PERIOD, ends the loop period, and

* ``A = floor(S / 2^G)``, the mean of ``|I| + |Q|`` in 1/16 step, 0 to 8,190;
* ``err = lg(TARGET) - lg(A)``, where TARGET is in the same unit;
* ``d = sign(err) * floor((|err| + h) / 2^s)``, with ``s`` = STEP,
  ``h = 2^(s - 1)`` for ``s > 0`` and ``h = 0`` for ``s = 0``, so that the
  step is rounded to nearest with halves away from zero;
* ``g' = min(max(g + d, -2048), 1023)``, where ``g`` is the gain in force
  when ``g'`` comes into force.

``lg`` is a logarithm in the gain's unit, 1/256 octave, taken piecewise
linear between powers of two. For ``x >= 1`` with ``b = floor(log2 x)``,

``lg(x) = 256 b + floor((x - 2^b) * 2^8 / 2^b)``

and ``lg(0) = -256``. The loop needs no divide. A loop that reaches -2,048 or
1,023 stays there until the error changes sign. An all-zero input drives the
gain to 1,023.

The sum and the count restart with the next sample. The new gain is in force
from the second sample after the one that ended the period, whatever that
sample's flags, so the sample right after it is still scaled with the old
gain. A load of settings (section 5.4) that reaches the requantizer with or
before the sample from which a new gain is in force drops it.

In HOLD and SET modes the loop does not run.

5.4 Loading settings
--------------------

The requantizer takes ENABLE and every REQUANT_CTRL and REQUANT_GAIN field.
It loads them as the marked sample arrives, and that sample is the first
scaled with them. Every load restarts the loop period with ``S = 0``. The
gain after a load is given in the following table.

=========================================== ===========================
Load                                        Gain
=========================================== ===========================
ENABLE clear                                GAIN, the start value
Enables a disabled port                     GAIN
IMMEDIATE APPLY                             GAIN
Port stays enabled, MODE = RUN or HOLD      Unchanged
Port stays enabled, MODE = SET              GAIN
=========================================== ===========================

A disabled port holds its start values, and its samples leave the loop and
the window figures unchanged.

5.5 Window figures
------------------

The requantizer keeps the window figures given in the following table. Sums
and counts are taken over the samples that are neither empty nor blanked and
whose port is enabled.

=========== ====== =============================================================
Figure      Bits   Value
=========== ====== =============================================================
OUT_POWER   48     Sum of ``floor((x_I^2 + x_Q^2) / 2^8)``, the input power in
                   ADC steps squared
SATURATED   32     Samples with one or both components saturated
END_GAIN    13     Gain in force in the cycle of the copy, signed
=========== ====== =============================================================

A window holds at most 2^24 samples, so no figure wraps or saturates. The
requantizer copies its figures into the snapshot as the window-marked sample
passes, with that sample's contribution included, and clears OUT_POWER and
SATURATED. The copy is made in cycle ``t' + 25``, so END_GAIN is the gain used
for the marked sample unless a load came in between.

5.6 Timing
----------

The requantizer takes the slot of strobe ``k`` in cycle ``t_k + 21`` and
outputs it in cycle ``t_k + 26``. Its snapshot holds the figures of a window
from cycle ``t' + 26``, with ``t' = t_(c+127)``.

GAIN holds a new value from cycle ``t_k + 22`` when it changes at the sample
in the slot of strobe ``k``, either by a load or by a loop update coming into
force. For an IMMEDIATE APPLY completed in cycle ``c``, the requantizer takes
its load in cycle ``c + 1`` and GAIN holds the start value from cycle
``c + 2``. Every sample that reached the requantizer in cycle ``c + 1`` or
earlier and leaves it in cycle ``c + 2`` or later leaves as empty, and adds
nothing to the loop or the figures.

6 Settings
==========

6.1 Staging and pending settings
--------------------------------

The host writes a port's settings into its staging registers (section 9.5).
Staging writes are accepted at any time and change nothing in the chain. One
write to the port's APPLY register copies every staging register of the port
into its pending settings, which the units load at one sample of the stream.
Every setting, P and the port enable included, can change in any APPLY, and
the chain needs no flush.

Each unit loads the pending settings when the sample that carries the apply
mark reaches it. The settings in force for a sample at a unit are therefore
those of the last load before the sample reached that unit, and every unit of
a port changes at the same sample of the stream. The blanker loads twice: at
its input, for the decisions made on incoming samples, and at its output,
when the marked sample leaves its delay line 127 strobes later.

A staging write that completes after an APPLY changes the staging register
only. The pending settings keep the values copied by the APPLY until the next
accepted APPLY.

6.2 APPLY
---------

A write to APPLY with IMMEDIATE clear that completes in cycle ``c`` is
accepted when BUSY is clear in cycle ``c``. In cycle ``c + 1``:

* the pending settings hold the staging values of cycle ``c``;
* APPLIED_AT holds ``n = SC(c + 1)``, the number of the next accepted strobe;
* BUSY is set.

Strobe ``n`` is the first strobe accepted in cycle ``c + 1`` or later, and its
samples carry the apply mark. A strobe accepted in cycle ``c`` itself comes
before the APPLY and is not marked. An APPLY that completes in the cycle
before a strobe marks that strobe, and an APPLY that completes in the cycle
of a strobe marks the next one.

Sample ``n`` is the first sample processed with the new settings by every
unit. BUSY stays set up to and including cycle ``t_(n+127) + D``, the cycle in
which the output of the marked sample leaves the block, and is clear from
cycle ``t_(n+127) + D + 1``. The pending settings are held while BUSY is set.
An APPLY with IMMEDIATE clear that completes while BUSY is set is refused with
PSLVERR and changes nothing.

6.3 IMMEDIATE APPLY
-------------------

A write to APPLY with IMMEDIATE set is accepted whether or not BUSY is set. It
serves start-up and a port whose strobes have stopped. If it completes in
cycle ``c``, then with ``n = SC(c + 1)``:

* the pending settings hold the staging values of cycle ``c`` in cycle
  ``c + 1``, and APPLIED_AT holds ``n``;
* BUSY is clear from cycle ``c + 1``, and any apply mark in flight, including
  one waiting for its strobe, is dropped;
* every unit of the port loads the pending settings and its start values in
  cycle ``c + 1``, and sample ``n`` is the first sample processed with them;
* the blanker's delay line reads as empty, so the outputs of strobes ``n`` to
  ``n + 126`` carry empty samples;
* every sample of the port that is inside the chain in cycle ``c + 1`` becomes
  empty, so every output of the port in cycles ``c + 1`` to ``c + D`` is zero
  with its blank flag set.

Every output of the port whose sample entered before sample ``n`` is
therefore zero with its blank flag set, and none of those samples changes a
unit's state. The window marks of the emptied samples stay in place, so the
copies of a window in flight are still made (section 7).

6.4 Port enable
---------------

A port is enabled from the sample whose settings have ENABLE set. Enabling a
port starts every unit of the port from its start values at the marked sample.
A disabled port outputs zeros with the blank flag clear, unless the sample is
empty, and its units hold their start values.

6.5 Requests that meet
----------------------

The outcome when two requests meet on one register or resource is given in
the following table.

=============================================== ==========================================================
Case                                            Outcome
=============================================== ==========================================================
APPLY completes in the cycle before a strobe    That strobe carries the apply mark
APPLY completes in the cycle of a strobe        The strobe is not marked, and the next accepted one is
APPLY marks the sample that ends a window       The sample carries both marks. It is processed with the
                                                new settings and its contribution belongs to the window
                                                that it ends
IMMEDIATE APPLY with an apply mark in flight    The mark is dropped, and BUSY clears in cycle ``c + 1``
IMMEDIATE APPLY with a window mark in flight    The window mark stays, and its copies are made as usual
Staging write after an APPLY                    The staging register changes, the pending settings do not
APPLY while BUSY, IMMEDIATE clear               Refused with PSLVERR, nothing changes
Snapshot read while a window's copies are made  The read returns the value of the cycle before its
                                                completion, so it may be of either window. SEQUENCE tells
Status clear in the cycle an event sets the bit The bit stays set
Strobe within four cycles of an accepted one    Ignored and RATE set, and the sample counter and the
                                                chains do not see it
=============================================== ==========================================================

7 Windows and snapshots
=======================

7.1 Window marks
----------------

A measurement window is 2^W samples, with W from 10 to 24 in the WINDOW
register. A window ends at every accepted strobe ``c`` whose number has its
low W bits all ones, with the W in force in cycle ``t_c``. The samples of
strobe ``c`` carry the window mark down both chains. The first window after
reset starts at strobe 0, and a change of W moves the next window end to the
next strobe whose number matches the new W.

Each unit adds the contribution of the marked sample to its window figures,
copies them into its snapshot registers and clears them as the marked sample
passes it. The blanker copies the figures of its input (OVER, FULL_SCALE and
IN_POWER) as the marked sample enters, and those of its output (BLANKED and
PULSES) as the marked sample leaves its delay line. The unit sections give
each figure.

7.2 Copy cycles and the sequence number
---------------------------------------

SEQUENCE is a 16-bit count that steps twice per window. It steps to an odd
value in cycle ``t_c + 1``, as the mark enters the chains, and to the next
even value in cycle ``t_(c+127) + D``, as the output of the marked sample
leaves the block. WINDOW is set in IRQ_STATUS in that same cycle. Every
snapshot register changes only while SEQUENCE is odd, in the cycles given in
the following table, with ``t' = t_(c+127)``.

================================== ===================== ==============================
Snapshot                           Holds the new figure  Unit
================================== ===================== ==============================
SEQUENCE odd                       ``t_c + 1``           Control
OVER, FULL_SCALE, IN_POWER         ``t_c + 9``           Blanker input
BLANKED, PULSES                    ``t' + 9``            Blanker output
Z, Z_MEAN, LOCKED, REMOVED of j    ``t' + 17 + 3 j``     Notch stage ``j``
OUT_POWER, SATURATED, GAIN         ``t' + 26``           Requantizer
SEQUENCE even, WINDOW              ``t' + 27``           Control
================================== ===================== ==============================

If strobes pause, the copies wait with the marked sample, and SEQUENCE stays
odd.

7.3 Reading snapshots
---------------------

A host reads SEQUENCE, then the snapshot registers that it needs, then
SEQUENCE again. The snapshots belong to one window when both reads of
SEQUENCE are equal and even. A window is 1,024 strobes or more, so a host that
starts within 1,024 strobes of the WINDOW event has time to read every
snapshot of both ports.

8 Events and interrupt
======================

Events set sticky bits in IRQ_STATUS, which a write of ones clears. A bit that
an event sets in the cycle of the write that clears it stays set. The
interrupt is ``irq = |(IRQ_STATUS & IRQ_ENABLE)``, so irq follows the two
registers in the same cycle. The events of port ``p`` are given in the
following table, with the cycle from which the bit reads as set.

============== ================================================== =====================
Bit            Event                                              Set in cycle
============== ================================================== =====================
WINDOW         SEQUENCE steps to even in cycle ``e``              ``e``
RATE           A strobe in cycle ``t`` is ignored                 ``t + 1``
LOCK_p         A stage of port ``p`` changes its lock state,       ``u + 1``
               first shown in cycle ``u``
BLANK_HIGH_p   SEQUENCE steps to even in cycle ``e`` and BLANKED   ``e``
               of port ``p`` is at or above BLANK_LIMIT in
               cycle ``e - 1``
BLANK_LONG_p   A blanking run of port ``p`` reaches its run        ``u + 1``
               limit L in cycle ``u``
CLIP_HIGH_p    SEQUENCE steps to even in cycle ``e`` and           ``e``
               FULL_SCALE of port ``p`` is at or above
               CLIP_LIMIT in cycle ``e - 1``
============== ================================================== =====================

The notch section gives the cycle ``u`` in which a stage's lock state changes,
which is the first cycle in which its LIVE_LOCK holds the new state. The
blanker section gives the cycle ``u`` in which a run reaches L.

9 Registers
===========

The registers sit on APB4 with 32-bit data. The address map is given in the
following table, with byte addresses. Port ``p`` (0 or 1) has a page of
registers at ``0x0100 + 0x0100 p`` and a page of snapshots at
``0x0400 + 0x0100 p``.

=============== ================ ===== ==================================================
Address         Name             Type  Description
=============== ================ ===== ==================================================
0x0000          ID               RO    Identity
0x0004          SAMPLE_COUNT     RO    Sample counter
0x0008          WINDOW           RW    Window size W
0x000C          SEQUENCE         RO    Window sequence number
0x0010          IRQ_STATUS       RW1C  Interrupt status
0x0014          IRQ_ENABLE       RW    Interrupt enables
0x0100-0x01FF   PORT0            mix   Port 0 registers (section 9.3)
0x0200-0x02FF   PORT1            mix   Port 1 registers
0x0400-0x04FF   SNAP0            RO    Port 0 snapshots (section 9.7)
0x0500-0x05FF   SNAP1            RO    Port 1 snapshots
=============== ================ ===== ==================================================

9.1 Bus behaviour
-----------------

A transfer is taken in its setup phase, when psel is high and no transfer is
in progress. A write completes in the first cycle of its access phase, with no
wait state, and a read completes in the second, with one wait state. A write
that completes in cycle ``c`` takes effect in cycle ``c + 1``. A read that
completes in cycle ``c`` returns the value of the register in cycle ``c - 1``.

Address bits 1:0 and pstrb are ignored, so every write writes the whole word.
Bits that no table names read as zero and are ignored by writes. A signed
field reads sign-extended to bit 31. A write to a read-only register is
ignored without an error, and a read of APPLY returns zero. pslverr is valid
with pready and marks a refused access (section 10). A refused write changes
nothing, and a refused read returns zero.

9.2 Global registers
--------------------

The global register fields are given in the following table.

============ ======= ====== ========================================================
Register     Bits    Reset  Field
============ ======= ====== ========================================================
ID           31:16   0x504D Identity
ID           15:12   0      Version major
ID           11:8    1      Version minor
ID           7:4     4      Notch stages per port
ID           3:0     2      Ports
SAMPLE_COUNT 31:0    0      ``SC``, the number of accepted strobes
WINDOW       4:0     16     W, window of 2^W samples, 10 to 24
SEQUENCE     15:0    0      Window sequence number
IRQ_STATUS   0       0      WINDOW
IRQ_STATUS   1       0      RATE
IRQ_STATUS   4       0      LOCK_0
IRQ_STATUS   5       0      BLANK_HIGH_0
IRQ_STATUS   6       0      BLANK_LONG_0
IRQ_STATUS   7       0      CLIP_HIGH_0
IRQ_STATUS   8       0      LOCK_1
IRQ_STATUS   9       0      BLANK_HIGH_1
IRQ_STATUS   10      0      BLANK_LONG_1
IRQ_STATUS   11      0      CLIP_HIGH_1
IRQ_ENABLE   1:0     0      Enables of WINDOW and RATE
IRQ_ENABLE   11:4    0      Enables of the port events, in the IRQ_STATUS positions
============ ======= ====== ========================================================

The ID register reads 0x504D0142.

9.3 Port registers
------------------

The registers of port ``p`` are given in the following table, as offsets from
``0x0100 + 0x0100 p``. Stage ``j`` runs from 0 to 3, and stage 0 is the first
after the blanker.

=================== ================ ===== ==============================================
Offset              Name             Type  Description
=================== ================ ===== ==============================================
0x00                APPLY            WO    Apply the staged settings
0x04                BUSY             RO    An apply mark is in the chain
0x08                APPLIED_AT       RO    Sample number of the last APPLY
0x0C                BLANK_LIMIT      RW    Limit of BLANK_HIGH
0x10                CLIP_LIMIT       RW    Limit of CLIP_HIGH
0x14                GAIN             RO    Gain in force
0x20                ENABLE           RW    Staged port enable
0x24                BLANK_CTRL       RW    Staged blanker control
0x28                BLANK_LEVEL      RW    Staged threshold and factor
0x2C                BLANK_MEAN       RW    Staged start of the mean
0x30                BLANK_HOLD       RW    Staged hold and run limit
0x34                REQUANT_CTRL     RW    Staged gain loop control
0x38                REQUANT_GAIN     RW    Staged set gain
0x40 + 0x10 j       NOTCH_CTRL       RW    Staged mode, pole and step of stage ``j``
0x44 + 0x10 j       NOTCH_LOCK       RW    Staged lock thresholds of stage ``j``
0x48 + 0x10 j       NOTCH_Z_RE       RW    Staged start z of stage ``j``, real part
0x4C + 0x10 j       NOTCH_Z_IM       RW    Staged start z of stage ``j``, imaginary part
0x80 + 0x10 j       LIVE_Z_RE        RO    z in force in stage ``j``, real part
0x84 + 0x10 j       LIVE_Z_IM        RO    z in force in stage ``j``, imaginary part
0x88 + 0x10 j       LIVE_LOCK        RO    Lock state of stage ``j``
=================== ================ ===== ==============================================

9.4 Control fields
------------------

The control fields of a port are given in the following table.

============ ======= =========== ===================================================
Register     Bits    Reset       Field
============ ======= =========== ===================================================
APPLY        0       0           IMMEDIATE
BUSY         0       0           BUSY
APPLIED_AT   31:0    0           Number of the strobe marked by the last accepted APPLY
BLANK_LIMIT  31:0    0xFFFFFFFF  Blanked count of a window that sets BLANK_HIGH
CLIP_LIMIT   31:0    0xFFFFFFFF  Full-scale count of a window that sets CLIP_HIGH
GAIN         12:0    0           Gain in force, signed (requantizer section)
LIVE_Z_RE    17:0    0           Real part of z, signed, 16 fraction bits
LIVE_Z_IM    17:0    0           Imaginary part of z, signed, 16 fraction bits
LIVE_LOCK    0       0           LOCKED
============ ======= =========== ===================================================

The live values follow the units. GAIN, LIVE_Z_RE, LIVE_Z_IM and LIVE_LOCK
change in the cycles that the unit sections give. In reset and while the port
is disabled they hold the start values of the settings in force.

9.5 Staged settings
-------------------

The staged settings of a port are given in the following table, with the range
of each field. A write that puts any field outside its range is refused. The
pending settings reset to the same values as the staging registers, and a
staging register reads back the value last written.

============ ======= ====== ============ ==============================================
Register     Bits    Reset  Range        Field
============ ======= ====== ============ ==============================================
ENABLE       0       0      any          ENABLE, the port is enabled
BLANK_CTRL   0       0      any          ENABLE, blanking is on
BLANK_CTRL   1       0      any          ADAPTIVE, the threshold follows the mean
BLANK_CTRL   11:8    0      0 to 12      MEAN_SHIFT, a
BLANK_CTRL   22:16   0      any          PRE, P, 0 to 127 samples
BLANK_LEVEL  9:0     0      any          THRESHOLD, host threshold
BLANK_LEVEL  23:16   0      any          FACTOR, unsigned, 4 fraction bits
BLANK_MEAN   9:0     0      any          MEAN_START, start value of the mean
BLANK_HOLD   11:0    0      any          HOLD, H, 0 to 4,095 samples
BLANK_HOLD   31:16   0      any          RUN_LIMIT, L, 0 to 65,535 samples
REQUANT_CTRL 1:0     0      0 to 2       MODE, 0 RUN, 1 HOLD, 2 SET
REQUANT_CTRL 11:8    0      any          PERIOD, G, loop period of 2^G samples
REQUANT_CTRL 19:16   0      any          STEP, loop step shift
REQUANT_CTRL 31:24   0      any          TARGET, target mean
REQUANT_GAIN 12:0    0      -2048 to     GAIN, set gain, signed, in octaves with 8
                            1023         fraction bits
NOTCH_CTRL   1:0     0      any          MODE, 0 OFF, 1 MONITOR, 2 AUTO, 3 ON
NOTCH_CTRL   4       0      any          FREEZE
NOTCH_CTRL   10:8    2      2 to 7       POLE, s
NOTCH_CTRL   19:16   0      any          STEP, m
NOTCH_LOCK   15:0    0      any          LOCK_ON, threshold of the mean of abs(z)^2
NOTCH_LOCK   31:16   0      any          LOCK_OFF, threshold of the mean of abs(z)^2
NOTCH_Z_RE   17:0    0      any          Start z, real part, signed, 16 fraction bits
NOTCH_Z_IM   17:0    0      any          Start z, imaginary part, signed
============ ======= ====== ============ ==============================================

9.6 Snapshot page
-----------------

The snapshot registers of port ``p`` are given in the following table, as
offsets from ``0x0400 + 0x0100 p``. A 48-bit figure is read as two words, the
low word at the lower address. Every snapshot resets to zero.

=================== ================= ===== ==============================================
Offset              Name              Bits  Figure
=================== ================= ===== ==============================================
0x00                OVER              31:0  Samples over the threshold
0x04                BLANKED           31:0  Samples blanked
0x08                PULSES            31:0  Blanking windows started
0x0C                FULL_SCALE        31:0  ADC samples at a full-scale code
0x10                IN_POWER_LO       31:0  Sum of I^2 + Q^2 at the input, bits 31:0
0x14                IN_POWER_HI       15:0  Bits 47:32
0x20                OUT_POWER_LO      31:0  Sum of I^2 + Q^2 at the requantizer input
0x24                OUT_POWER_HI      15:0  Bits 47:32
0x28                SATURATED         31:0  Saturated outputs
0x2C                END_GAIN          12:0  Gain at the window end, signed
0x40 + 0x20 j       Z_RE              17:0  z of stage ``j``, signed
0x44 + 0x20 j       Z_IM              17:0  z of stage ``j``, imaginary part, signed
0x48 + 0x20 j       Z_MEAN            15:0  Mean of abs(z)^2 of stage ``j``
0x4C + 0x20 j       LOCKED            0     Lock state of stage ``j``
0x50 + 0x20 j       REMOVED_LO        31:0  Power removed by stage ``j``, bits 31:0
0x54 + 0x20 j       REMOVED_HI        15:0  Bits 47:32, signed
=================== ================= ===== ==============================================

The unit sections define every figure. REMOVED_HI reads sign-extended to bit
31.

10 Errors
=========

An access is refused with pslverr in the cases given in the following table.
Every other access completes without an error.

=================================== ==============================================
Access                              Refused when
=================================== ==============================================
Read or write                       The address is outside the map, or an unused
                                    word inside it
Write to WINDOW                     W is below 10 or above 24
Write to a staging register         A field is outside its range (section 9.5)
Write to APPLY, IMMEDIATE clear     BUSY is set in the cycle of completion
=================================== ==============================================

11 Reset
========

While rst_n is low, adc_valid is ignored, out_valid, the output samples,
the blank flags, pready and irq are low, and no APB transfer is taken. A
transfer in progress when rst_n falls is dropped. Every register, staging and
pending setting, counter and unit state returns to its reset value: SC,
SEQUENCE, APPLIED_AT and IRQ_STATUS are zero, BUSY is clear, and every unit
holds the start values of the reset settings, so both ports are disabled.
Samples in the chains are dropped, and the delay lines read as empty, so the
outputs of strobes 0 to 126 carry empty samples.

The first cycle with rst_n high is a normal cycle: a strobe in it is accepted
as strobe 0, and a setup phase in it is taken and completes as section 9.1
gives. The block has one clock domain, so this reset is the only one.
