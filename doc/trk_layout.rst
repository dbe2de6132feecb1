=======================
Pasilla-TRK layout
=======================

1 Synthesis
===========

pa_trk is synthesized at the slow corner of the ASAP7 regular-Vt cells with
the one constraint file ``syn/pa_top.sdc``, as the acquisition engine is
(``make synth``, reports in ``build/synth/trk/``). The clock has a period of
2,444 ps, with an uncertainty of 50 ps for setup and 20 ps for hold, and the
paths from and to ports take no hold uncertainty. The block's ADC, APB and
interrupt ports meet logic of the surrounding chip, which gets 30 % of the
period on each side, and the port delays count from the virtual clock
``clk_ports``. The block takes the insertion delays of its unit
with the deepest clock tree, the channel memory (135 ps at the fast corner and
265 ps at the slow one, with a range of 20 ps and 40 ps either way).

The results of ``make synth`` are given in the following table. The worst
path runs in each lane from the code fraction through the carry of the code
NCO and the interval end into the load of the words in force. Synthesis
spends spare time on area, so its estimate of this path is close to zero,
while the routed lane keeps several hundred picoseconds on it (section 5).

================================================ ==============================
Item                                             Result
================================================ ==============================
Cells                                            166,707
Registers                                        30,516
Standard-cell area                               23,094 µm² (limit 25,000 µm²)
Macros                                           60 fakeregfile_32x46, 16
                                                 fakeram7_256x32, 1
                                                 fakeram7_256x256
Macro bits                                       284,928 (limit 327,680)
Worst setup slack, ideal clocks                  +36.6 ps (lane words in force)
Worst setup slack, layout estimate               +5.8 ps (lane code phase into the words in force)
================================================ ==============================

The macros are given in the following table, with the memory each holds.

============================= ======= ========== ==================================
Macro                         Count   Bits       Memory
============================= ======= ========== ==================================
fakeregfile_32x46             6       8,832      Block buffer, two banks
fakeregfile_32x46             30      44,160     Channel state, 10 a group
fakeregfile_32x46             18      26,496     Channel configuration, 6 a group
fakeregfile_32x46             6       8,832      Commit rows, 2 a group
fakeram7_256x32               16      131,072    Code RAM
fakeram7_256x256              1       65,536     Record FIFO
============================= ======= ========== ==================================

2 Partition
===========

The block is past the 40,000 cells up to which the layout flow takes a block
whole, so it is laid out unit by unit, as the acquisition engine is. Each unit
has a flat-port wrapper in ``syn/units/`` that connects its interfaces to
ports and adds no logic. It is synthesized, placed, routed and signed off with
the one layout config ``syn/config.mk`` and the one constraint file, and its
routed netlist is proved equal to its RTL. ``make pnr`` lays out the units as
the layout build ``trk``, beside the default and minimal builds of pa_top, and
``make pnr LAYOUT_BUILD=trk UNITS=pa_trk_lane`` lays out one of them.

The units are given in the following table. The twelve lanes are one netlist,
and the three channel memories differ only in the channel numbers that their
GROUP parameter sets, so one instance of each is laid out.

===================== ======================= ===================================
Unit                  Instances in pa_trk     Laid out
===================== ======================= ===================================
pa_trk_input          1                       once
pa_trk_lane           12                      once, for all twelve
pa_trk_chanmem        3                       once, GROUP 0, for all three
pa_trk_code           1                       once
pa_trk_comb           1                       once
pa_trk_record         1                       once
pa_trk_ctrl           1                       once
===================== ======================= ===================================

A wrapper names each port by its interface and signal (``sched_*``,
``chan_*``, ``fetch_*``, ``dump_*``, ``record_*``, ``head_*``,
``hostcode_*``, ``cfg_*``, ``families``), and a port that stands for
several instances of an interface is a packed array over them. The ADC and
APB ports keep the names of the acquisition engine's wrappers (``adc*``,
``apb_p*``, ``irq``). The tracker's boundaries sit in a part of the
constraint file of their own, which the acquisition engine's designs do not
read, and the reverse. The sign-off's ``check_setup`` found no port without
an input or output delay in any of the seven layouts.

3 Port budgets
==============

Each boundary between two units has one allowance, the time from the clock
pin of the driving flop to the port, as in section 3.2 of the acquisition
engine's layout document. The receiver takes the allowance as its maximum
input delay and the driver the period less the setup uncertainty less the
allowance as its maximum output delay, so the two shares of a boundary add up
to 2,394 ps by construction. For hold, the receiver's minimum input delay is
25 ps and the driver's minimum output delay -25 ps, and the port paths take
no hold uncertainty, because the two checks together cover the range of the
insertion delays (section 3.2 of the acquisition engine's layout document).

A registered output of a tracker unit gets 500 ps, where one of the
acquisition engine gets 300 ps. Most of these buses join one unit to the
twelve lanes or the three channel memories across the block, and in the
first unit layouts a flop took up to 340 ps to reach its pin on the edge of a
die with thousands of pins. A boundary with logic on both sides gets more,
and one whose path runs from an input of the driving unit through its logic
in the same cycle covers the allowance of that input as well.

The budgets are given in the following table. The worst slack of each side is
the worst setup slack at the slow corner over the paths from or to the
boundary's ports, in the routed layout of the unit on that side (``make
pnr``, sign-off timing of each unit's layout).

============================ ====================================== ========= ========= ========= ==========
Boundary                     Port patterns                          Driver    Receiver  Driver    Receiver
                                                                                        slack     slack
============================ ====================================== ========= ========= ========= ==========
pa_trk_input to lanes,       ``sched_*``                            500 ps    1,894 ps  279.5 ps  612.0 ps
channel memories and
pa_trk_ctrl
pa_trk_chanmem to lanes      ``chan_load*``                         900 ps    1,494 ps  129.2 ps  196.7 ps
Lanes to pa_trk_chanmem      ``chan_state*``, ``chan_started*``,    500 ps    1,894 ps  178.8 ps  1,348.7 ps
                             ``chan_missed*``
Lanes to pa_trk_code         ``fetch_req*``, ``fetch_addr*``        500 ps    1,894 ps  284.7 ps  784.0 ps
pa_trk_code to lanes, grant  ``fetch_gnt*``                         1,500 ps  894 ps    301.1 ps  384.8 ps
pa_trk_code to lanes, words  ``fetch_rvalid*``, ``fetch_rsource*``, 900 ps    1,494 ps  297.3 ps  693.7 ps
                             ``fetch_rdata*``
Lanes to pa_trk_comb         ``dump_valid*``, ``dump_data*``        500 ps    1,894 ps  281.1 ps  517.8 ps
pa_trk_comb to lanes         ``dump_take*``                         500 ps    1,894 ps  278.9 ps  1,672.2 ps
pa_trk_comb to               ``record_*``                           600 ps    1,794 ps  312.3 ps  1,002.7 ps
pa_trk_record
pa_trk_record to             ``head_valid``, ``head_data*``,        900 ps    1,494 ps  667.8 ps  682.1 ps
pa_trk_ctrl                  ``head_count*``, ``head_lost*``,
                             ``head_overflow``
pa_trk_ctrl to               ``head_pop``, ``lost_clear*``          1,300 ps  1,094 ps  154.4 ps  159.5 ps
pa_trk_record
pa_trk_ctrl to pa_trk_code   ``hostcode_req``, ``hostcode_write``,  500 ps    1,894 ps  234.2 ps  858.8 ps
                             ``hostcode_addr*``,
                             ``hostcode_wdata*``
pa_trk_code to pa_trk_ctrl   ``hostcode_ack``, ``hostcode_rdata*``  900 ps    1,494 ps  297.5 ps  850.1 ps
pa_trk_ctrl to               ``cfg_req*``, ``cfg_write*``,          500 ps    1,894 ps  234.5 ps  1,122.0 ps
pa_trk_chanmem               ``cfg_fetch*``, ``cfg_channel*``,
                             ``cfg_word*``, ``cfg_wdata*``,
                             ``cfg_cmd*``
pa_trk_chanmem to            ``cfg_ack*``, ``cfg_rdata*``,          1,100 ps  1,294 ps  155.6 ps  384.2 ps
pa_trk_ctrl                  ``cfg_config*``, ``cfg_event*``
pa_trk_ctrl to lanes         ``families*``                          500 ps    1,894 ps  269.7 ps  1,278.9 ps
Chip to pa_trk               ``adc*``, APB inputs (``apb_p*``)      733 ps    1,661 ps            759.7 ps
pa_trk to chip               APB outputs (``apb_p*``), ``irq``      1,661 ps  733 ps    326.4 ps
Chip to pa_trk               ``rst_n``                              244 ps    2,150 ps            1,122.0 ps
============================ ====================================== ========= ========= ========= ==========

Where a boundary has several receivers or drivers, the table gives the worst
of them. The schedule reaches pa_trk_ctrl with 612.0 ps to spare, a channel
memory with 940.1 ps and a lane with 1,199.2 ps. Four boundaries carry logic
on both sides in one cycle, which their allowances cover as follows.

1. Load (pa_trk_chanmem to lanes). The state and configuration come from the
   register-file macros through one gate, and the lane decodes fields such as
   the code length before its load registers. The load block is also passed
   straight from the schedule input to the load outputs.
2. Fetch grant (lanes to pa_trk_code and back). The arbiter grants from the
   requests in the same cycle, and the lane clears its request on the grant.
   The grant allowance (1,500 ps) covers the request allowance (500 ps), the
   arbiter and the wire back.
3. Configuration read (pa_trk_ctrl to pa_trk_chanmem and back). The channel
   memory picks the read word from the macro row by the word address of the
   same cycle, so the read allowance (1,100 ps) covers the address allowance
   (500 ps) and the word mux.
4. Pop (pa_trk_ctrl to pa_trk_record). The pop decision reads the head valid
   flag, so the pop allowance (1,300 ps) covers the head allowance (900 ps).

4 Insertion delays
==================

The port delays assume that the flops beyond a port see the insertion delay
of the unit's own clock tree, as section 3.1 of the acquisition engine's
layout document describes. The figures of each tracker unit were set from
the medians of a first layout and checked in later ones. The following table
gives the assumed figures of ``syn/pa_top.sdc`` and the medians of the
current layouts (``make pnr``, lines ``insertion_median``). Every median lies
within the range of 20 ps at the fast corner and 40 ps at the slow one that
the constraints allow for. pa_trk_comb at the fast corner is the closest to
the edge, 8.2 ps below its assumed figure.

=============== ======== ======== ======== ========
Unit            Assumed  Assumed  Median   Median
                BC (ps)  WC (ps)  BC (ps)  WC (ps)
=============== ======== ======== ======== ========
pa_trk_input          85      180     81.1    167.5
pa_trk_lane           75      155     76.7    152.7
pa_trk_chanmem       135      265    134.5    261.6
pa_trk_code          105      210    113.0    210.2
pa_trk_comb           60      110     51.8    104.4
pa_trk_record         55      100     52.9    102.5
pa_trk_ctrl           65      130     72.3    144.3
pa_trk               135      265
=============== ======== ======== ======== ========

pa_trk_code first had 125 ps and 250 ps. Its layout with those figures and
the port paths without hold uncertainty gave medians of 101.6 ps and
203.9 ps, 23.4 ps and 46.1 ps below them and outside the range, where the
layout before had given 112.6 ps and 212.6 ps. Its figures were therefore set
to 105 ps and 210 ps, near the middle of its last two medians, and the unit
was laid out again. The lower figures make its input paths need more hold
buffers (583 against 360 in the layout with the old figures).

5 Results
=========

The results below were measured by ``make pnr``, which prints them at its end
from the sign-off log and the equivalence checker's log of each unit. Each
slack is the worst over all paths at that corner on the extracted
parasitics. Cells are the standard cells without fill, decap and tap cells,
and their area comes from the router's cell report. Hold buffers are those
that the flow's hold repair inserted, which the cells include. The layout time
is the wall time of the flow and the sign-off of one unit, on two threads
with up to five units running at once on four cores of a shared machine.

The following table gives the results of each unit.

=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
Unit            Setup   Setup   Hold    Hold    Unrouted DRC Equivalence Cells   Cell area  Hold    Macros Layout
                WC (ps) BC (ps) WC (ps) BC (ps) nets                             (µm²)      buffers        time
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
pa_trk_input      279.5   463.0    40.5    25.9        0   0 proved        2,125      272.9     612      6  267 s
pa_trk_lane       178.8   395.5    38.2    23.0        0   0 proved       19,519    2,225.8   4,551      0  354 s
pa_trk_chanmem    129.2   231.8    43.2    23.6        0   0 proved       17,039    1,679.4   1,135     18  503 s
pa_trk_code       297.3   595.1    61.2    17.9        0   0 proved        3,531      355.2     583     16  364 s
pa_trk_comb       278.9   426.4    62.9    24.2        0   0 proved       15,451    1,618.3     754      0  324 s
pa_trk_record     159.5   562.5    43.8    22.9        0   0 proved        6,961      772.0   2,444      1  219 s
pa_trk_ctrl       154.4   239.4    44.8    25.2        0   0 proved        9,663    1,094.6     624      0  242 s
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======

The block holds twelve lanes and three channel memories, so its units add up
to the figures of the following table, beside those of the layouts made while
the port paths still took the hold uncertainty of 20 ps.

=========================================== ============== ===================
Item                                        Sum of units   Port paths with
                                                           20 ps uncertainty
=========================================== ============== ===================
Cells                                       323,076        343,527
Standard-cell area                          35,860.8 µm²   37,138.3 µm²
Hold buffers                                63,034         83,550
=========================================== ============== ===================

The standard-cell area stays past the limit of 25,000 µm² of the
specification, which synthesis of the whole block meets (23,094 µm²). The
following table splits the sum, with twelve lanes and three channel
memories, by the names that the flow gives the cells it inserts and with the
area of each cell from its LEF size. Tie cells make up the remaining
136.5 µm² and are not counted as cells. This split and the one of the hold
buffers below were taken once from the layouts of ``make pnr`` with the
router's timer and are not printed by the make target.

================================================== ========== ============
Cells                                              Count      Area (µm²)
================================================== ========== ============
Cells of synthesis, after sizing                   170,869    23,590.5
Input and output buffers at the unit ports         81,684     5,980.2
Hold buffers                                       63,034     5,322.7
Other repair buffers                               5,803      501.4
Clock tree buffers                                 1,686      329.8
================================================== ========== ============

The hold buffers are split in the following table by the worst hold path
through each buffer at the fast corner.

================================================== ==========
Hold path                                          Buffers
================================================== ==========
Input to flop                                      45,052
Input to output                                    1,468
Flop to output                                     5,875
Flop to flop                                       10,639
================================================== ==========

Most of the area past synthesis therefore sits at the unit ports, which exist
only because the block is laid out unit by unit. The flow buffers every port
of a unit, and 52,395 of the 63,034 hold buffers are on paths from or to a
port, where the far flop's clock is only known to within the range of
section 4. The port buffers and the hold buffers together take 11,302.9 µm².
A lane alone holds 3,379 port buffers (247.9 µm²) and 4,551 hold buffers
(387.2 µm²), of which 3,529 are on input paths. The input paths are repaired
to the same margin of 30 ps as every other path, although they gained hold
between the estimate and the extracted layout in the measurements of
section 4 of the acquisition engine's layout document. The units synthesized
on their own add up to 24,690.0 µm², 1,596 µm² more than the whole block.
The assembled block has not been laid out, so its own count is not known.

Every routed netlist is proved equal to the RTL of its wrapper, with the
memory macros compared at their pins.

6 Lane timing
=============

The lane's path from the code fraction through the carry of the code NCO and
the interval end into the load of the words in force is the worst path of
the block in synthesis (section 1). In the routed lane it keeps +453.4 ps at
the slow corner and +1,451.9 ps at the fast one. The lane's worst setup slack
at the slow corner is +178.8 ps, on the state outputs.
