=======================
Pasilla-TRK layout
=======================

1 Synthesis
===========

pa_trk is synthesized at the slow corner of the ASAP7 regular-Vt cells with
the one constraint file ``syn/pa_top.sdc``, as the acquisition engine is
(``make synth``, reports in ``build/synth/trk/``). The clock has a period of
2,444 ps, with an uncertainty of 50 ps for setup and 20 ps for hold. The
block's ADC, APB and interrupt ports meet logic of the surrounding chip, which
gets 30 % of the period on each side, and the port delays count from the
virtual clock ``clk_ports``. The block takes the insertion delays of its unit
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
25 ps and the driver's minimum output delay -5 ps.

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
pa_trk_input to lanes,       ``sched_*``                            500 ps    1,894 ps  279.4 ps  577.5 ps
channel memories and
pa_trk_ctrl
pa_trk_chanmem to lanes      ``chan_load*``                         900 ps    1,494 ps  128.7 ps  189.3 ps
Lanes to pa_trk_chanmem      ``chan_state*``, ``chan_started*``,    500 ps    1,894 ps  174.9 ps  1,290.3 ps
                             ``chan_missed*``
Lanes to pa_trk_code         ``fetch_req*``, ``fetch_addr*``        500 ps    1,894 ps  283.8 ps  792.0 ps
pa_trk_code to lanes, grant  ``fetch_gnt*``                         1,500 ps  894 ps    293.8 ps  301.0 ps
pa_trk_code to lanes, words  ``fetch_rvalid*``, ``fetch_rsource*``, 900 ps    1,494 ps  321.5 ps  710.1 ps
                             ``fetch_rdata*``
Lanes to pa_trk_comb         ``dump_valid*``, ``dump_data*``        500 ps    1,894 ps  281.2 ps  515.1 ps
pa_trk_comb to lanes         ``dump_take*``                         500 ps    1,894 ps  278.2 ps  1,647.0 ps
pa_trk_comb to               ``record_*``                           600 ps    1,794 ps  311.8 ps  1,035.7 ps
pa_trk_record
pa_trk_record to             ``head_valid``, ``head_data*``,        900 ps    1,494 ps  661.9 ps  660.7 ps
pa_trk_ctrl                  ``head_count*``, ``head_lost*``,
                             ``head_overflow``
pa_trk_ctrl to               ``head_pop``, ``lost_clear*``          1,300 ps  1,094 ps  159.8 ps  121.3 ps
pa_trk_record
pa_trk_ctrl to pa_trk_code   ``hostcode_req``, ``hostcode_write``,  500 ps    1,894 ps  233.6 ps  865.2 ps
                             ``hostcode_addr*``,
                             ``hostcode_wdata*``
pa_trk_code to pa_trk_ctrl   ``hostcode_ack``, ``hostcode_rdata*``  900 ps    1,494 ps  321.6 ps  827.1 ps
pa_trk_ctrl to               ``cfg_req*``, ``cfg_write*``,          500 ps    1,894 ps  233.6 ps  1,059.6 ps
pa_trk_chanmem               ``cfg_fetch*``, ``cfg_channel*``,
                             ``cfg_word*``, ``cfg_wdata*``,
                             ``cfg_cmd*``
pa_trk_chanmem to            ``cfg_ack*``, ``cfg_rdata*``,          1,100 ps  1,294 ps  148.9 ps  391.1 ps
pa_trk_ctrl                  ``cfg_config*``, ``cfg_event*``
pa_trk_ctrl to lanes         ``families*``                          500 ps    1,894 ps  269.8 ps  1,278.9 ps
Chip to pa_trk               ``adc*``, APB inputs (``apb_p*``)      733 ps    1,661 ps            766.7 ps
pa_trk to chip               APB outputs (``apb_p*``), ``irq``      1,661 ps  733 ps    326.5 ps
Chip to pa_trk               ``rst_n``                              244 ps    2,150 ps            1,053.7 ps
============================ ====================================== ========= ========= ========= ==========

Where a boundary has several receivers or drivers, the table gives the worst
of them. The schedule reaches pa_trk_ctrl with 577.5 ps to spare, a channel
memory with 824.8 ps and a lane with 1,144.4 ps. Four boundaries carry logic on both sides in one cycle, which their allowances
cover as follows.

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
the medians of a first layout and checked in a second. The following table
gives the assumed figures of ``syn/pa_top.sdc`` and the medians of the
current layouts (``make pnr``, lines ``insertion_median``). Every median lies
within the range of 20 ps at the fast corner and 40 ps at the slow one that
the constraints allow for. pa_trk_code is the closest to the edge, 37.4 ps
below its assumed figure at the slow corner, where its first layout had been
1.7 ps above it.

=============== ======== ======== ======== ========
Unit            Assumed  Assumed  Median   Median
                BC (ps)  WC (ps)  BC (ps)  WC (ps)
=============== ======== ======== ======== ========
pa_trk_input          85      180     81.3    167.9
pa_trk_lane           75      155     76.8    152.8
pa_trk_chanmem       135      265    140.4    263.0
pa_trk_code          125      250    112.6    212.6
pa_trk_comb           60      110     52.3    104.8
pa_trk_record         55      100     53.5    103.2
pa_trk_ctrl           65      130     72.3    144.5
pa_trk               135      265
=============== ======== ======== ======== ========

5 Results
=========

The results below were measured by ``make pnr``, which prints them at its end
from the sign-off log and the equivalence checker's log of each unit. Each
slack is the worst over all paths at that corner on the extracted
parasitics. Cells are the standard cells without fill, decap and tap cells,
and their area comes from the router's cell report. Hold buffers are those
that the flow's hold repair inserted, which the cells include. The layout time
is the wall time of the flow and the sign-off of one unit, on three threads
with two units running at once on a shared machine.

The following table gives the results of each unit.

=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
Unit            Setup   Setup   Hold    Hold    Unrouted DRC Equivalence Cells   Cell area  Hold    Macros Layout
                WC (ps) BC (ps) WC (ps) BC (ps) nets                             (µm²)      buffers        time
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
pa_trk_input      279.4   462.0    40.6    26.8        0   0 proved        2,168      275.9     654      6  214 s
pa_trk_lane       174.9   392.9    29.5    22.1        0   0 proved       21,005    2,313.8   6,036      0  320 s
pa_trk_chanmem    128.7   231.6    53.8    26.6        0   0 proved       17,593    1,726.1   1,718     18  543 s
pa_trk_code       293.8   622.5    60.8    10.3        0   0 proved        3,503      353.9     560     16  275 s
pa_trk_comb       278.2   425.7    41.1    25.0        0   0 proved       15,452    1,618.3     755      0  301 s
pa_trk_record     121.3   542.2    56.5    23.0        0   0 proved        7,748      841.5   3,226      1  235 s
pa_trk_ctrl       159.8   240.8    46.5    25.2        0   0 proved        9,817    1,104.8     769      0  252 s
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======

The block holds twelve lanes and three channel memories, so its units add up
to the figures of the following table. The standard-cell area is past the
limit of 25,000 µm² of the specification, which synthesis meets
(23,094 µm²), because of the hold buffers. They are placed against the port
budgets of each unit on its own, and the assembled block has not been laid
out, so its own count is not known.

=========================================== ==============
Item                                        Sum of units
=========================================== ==============
Cells                                       343,527
Standard-cell area                          37,138.3 µm²
Hold buffers                                83,550
=========================================== ==============

Every routed netlist is proved equal to the RTL of its wrapper, with the
memory macros compared at their pins.

6 Lane timing
=============

The lane's path from the code fraction through the carry of the code NCO and
the interval end into the load of the words in force is the worst path of
the block in synthesis (section 1). In the routed lane it keeps +376.1 ps at
the slow corner and +1,421.5 ps at the fast one. The lane's worst setup slack
at the slow corner is +174.9 ps, on the state outputs.
