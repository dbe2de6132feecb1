=======================
Pasilla-MIT layout
=======================

1 Synthesis
===========

pa_mit is synthesized whole at the slow corner of the ASAP7 regular-Vt cells
with the one constraint file ``syn/pa_top.sdc``, as the other two blocks are
(``make synth``, reports in ``build/synth/mit/``). The block has not been
placed or routed. This document therefore gives synthesis figures only, and
no layout, hold, sign-off timing or equivalence result exists for pa_mit yet.

The clock has a period of 2,444 ps with a setup uncertainty of 50 ps. The
block has no unit boundaries in the constraints, since it is synthesized
whole. Its ADC, sample output, APB and interrupt ports meet logic of the
surrounding chip, which gets 30 % of the period on each side, and the port
delays count from the virtual clock ``clk_ports`` as in section 3.1 of the
acquisition engine's layout document.

2 Insertion delay estimate
==========================

The port delays assume an insertion delay of 100 ps at the fast corner and
195 ps at the slow one, with the range of 20 ps and 40 ps either way that the
other blocks take. These figures are an estimate until the block is laid
out. They follow the trend of the laid-out units that hold no large macros,
whose figures grow by about 10 ps at the fast corner and 18 ps at the slow
one for each doubling of the register count. pa_mit has 12,330 registers,
1.5 doublings above pa_ctrl. The units behind the estimate are given in the
following table, with their register counts from the synthesis of each unit
(``make build/synth/units/<build>/<unit>/area_split.rpt``) and the assumed
figures of the constraint file.

=============== ============ ======== ========
Unit            Registers    BC (ps)  WC (ps)
=============== ============ ======== ========
pa_trk_ctrl            1,125       65      130
pa_frontend            1,707       70      135
pa_trk_lane            2,093       75      155
pa_peak                3,664       80      155
pa_ctrl                4,272       85      165
pa_mit                12,330      100      195
=============== ============ ======== ========

The median of the first layout must be checked against these figures, as it
was for every unit of the other blocks.

3 Results
=========

The results of ``make synth`` are given in the following table.

========================================== =====================================
Item                                       Result
========================================== =====================================
Cells                                      90,467
Registers                                  12,456
Standard-cell area                         12,199 µm² (limit 10,000 µm²)
Macros                                     4 fakeregfile_32x46, 330 µm²
Macro bits                                 5,888 (limit 8,192)
Worst setup slack, ideal clocks            -224.8 ps (notch stage multiplier)
Worst setup slack, layout estimate         +6 ps
========================================== =====================================

The standard-cell area misses its limit by 2,199 µm² (22 %). Registers take
29.8 % of it, the full adders of the multipliers and adders 16.8 %, AO32
cells 14.9 % (15,559 of them, more than there are registers) and inverters
7.6 %. The macros stay within their limit.

4 Area by unit
==============

The notch stages hold most of the area. The following table gives the
standard-cell area of each unit. It was measured once by a synthesis of
pa_mit with the same constraints that keeps the four unit modules as their
own hierarchy. ``make synth`` does not run this synthesis. The kept
boundaries stop optimization across units, so its total lies 64 µm² above
the figure of section 3. The blanker's figures leave out its two macros.

============== ========== =================== ============ ======== ==========
Unit           Instances  Area per instance   Area summed  Share    Registers
                          (µm²)               (µm²)                 each
============== ========== =================== ============ ======== ==========
pa_mit_notch   8          1,085.8             8,686.4      71.2 %   921
pa_mit_blank   2          547.3 to 547.6      1,094.9      9.0 %    833
pa_mit_requant 2          544.0 to 544.4      1,088.4      8.9 %    605
pa_mit_ctrl    1          1,315.3             1,315.3      10.8 %   2,083
Top level      1          9.5                 9.5          0.1 %    19
Total                                         12,194.5     100 %    12,346
============== ========== =================== ============ ======== ==========

Each notch stage time-shares four 17 x 13 multipliers across the prediction,
the squares of the candidate z and the gradient, and has one more for the
removed power. Its registers hold the state, the prediction, the settings in
force, z, the window figures and their snapshots, which the specification
sets. The control unit's registers are mostly the staging and pending
settings of both ports (1,652 bits).

5 Memories
==========

Each blanker keeps its delay line of 128 samples in two register-file
macros, as given in the following table.

=================== ====== ====== =======================================================
Macro               Count  Bits   Memory
=================== ====== ====== =======================================================
fakeregfile_32x46   4      5,888  Blanker delay lines, two banks a port, two 22-bit
                                  samples (I, Q, window and apply marks) a word
=================== ====== ====== =======================================================

6 Timing
========

The layout estimate of ``make synth`` meets the clock with 6 ps to spare.
Synthesis spends spare time on area, so this estimate stays close to zero.
Its latest paths end in the product registers of a notch stage's first
multiplier, whose operands and rounding come from registers of the same
stage. The latest port path runs from ``adc_valid`` into APPLIED_AT, with
217 ps to spare.

With ideal clocks the worst slack is -224.8 ps. This figure is taken before
any repair, with every net of high fanout still unbuffered. The ten worst
paths of ``paths_max.rpt`` all end in the product registers of the first
multiplier of a notch stage, and the total negative slack by this measure
is -67,063 ps. The first layout of the block must show whether any path
fails after repair.
