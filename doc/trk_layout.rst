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
``clk_ports``. The block takes insertion delays deeper than those of any of
its units (135 ps at the fast corner and 265 ps at the slow one, with a range
of 20 ps and 40 ps either way).

The results of ``make synth`` are given in the following table. The worst
path runs in each lane from the code fraction through the carry of the code
NCO and the interval end into the load of the words in force. Synthesis
spends spare time on area, so its estimate of this path is close to zero,
while the routed lane keeps several hundred picoseconds on it (section 5).

================================================ ==============================
Item                                             Result
================================================ ==============================
Cells                                            167,346
Registers                                        30,528
Standard-cell area                               23,177 µm² (limit 25,000 µm²)
Macros                                           60 fakeregfile_32x46, 16
                                                 fakeram7_256x32, 1
                                                 fakeram7_256x256
Macro bits                                       284,928 (limit 327,680)
Worst setup slack, ideal clocks                  +25.7 ps (lane words in force)
Worst setup slack, layout estimate               +7 ps (lane code phase into the words in force)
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
read, and the reverse. The sign-off fails on a port without an input or
output delay and on an unconstrained endpoint, and all seven layouts pass
it.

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
the worst setup slack at the slow corner in the routed layout of the unit on
that side, over the paths that end at the boundary's outputs for the driver
and over the paths from its inputs to registers and macros for the receiver,
so that a path from an input straight to an output counts on the driver's
side. These slacks were taken once from the layouts of ``make pnr`` with the
router's timer and are not printed by the make target.

============================ ====================================== ========= ========= ========= ==========
Boundary                     Port patterns                          Driver    Receiver  Driver    Receiver
                                                                                        slack     slack
============================ ====================================== ========= ========= ========= ==========
pa_trk_input to lanes,       ``sched_*``                            500 ps    1,894 ps  276.2 ps  676.9 ps
channel memories and
pa_trk_ctrl
pa_trk_chanmem to lanes      ``chan_load*``                         900 ps    1,494 ps  128.8 ps  265.9 ps
Lanes to pa_trk_chanmem      ``chan_state*``, ``chan_started*``,    500 ps    1,894 ps  200.0 ps  1,456.0 ps
                             ``chan_missed*``
Lanes to pa_trk_code         ``fetch_req*``, ``fetch_addr*``        500 ps    1,894 ps  285.3 ps  863.6 ps
pa_trk_code to lanes, grant  ``fetch_gnt*``                         1,500 ps  894 ps    281.9 ps  446.0 ps
pa_trk_code to lanes, words  ``fetch_rvalid*``, ``fetch_rsource*``, 900 ps    1,494 ps  338.4 ps  699.4 ps
                             ``fetch_rdata*``
Lanes to pa_trk_comb         ``dump_valid*``, ``dump_data*``        500 ps    1,894 ps  293.1 ps  547.1 ps
pa_trk_comb to lanes         ``dump_take*``                         500 ps    1,894 ps  285.0 ps  1,709.1 ps
pa_trk_comb to               ``record_*``                           600 ps    1,794 ps  321.6 ps  1,078.7 ps
pa_trk_record
pa_trk_record to             ``head_valid``, ``head_data*``,        900 ps    1,494 ps  659.1 ps  736.2 ps
pa_trk_ctrl                  ``head_count*``, ``head_lost*``,
                             ``head_overflow``
pa_trk_ctrl to               ``head_pop``, ``lost_clear*``          1,300 ps  1,094 ps  156.2 ps  160.5 ps
pa_trk_record
pa_trk_ctrl to pa_trk_code   ``hostcode_req``, ``hostcode_write``,  500 ps    1,894 ps  260.4 ps  934.0 ps
                             ``hostcode_addr*``,
                             ``hostcode_wdata*``
pa_trk_code to pa_trk_ctrl   ``hostcode_ack``, ``hostcode_rdata*``  900 ps    1,494 ps  338.9 ps  907.4 ps
pa_trk_ctrl to               ``cfg_req*``, ``cfg_write*``,          500 ps    1,894 ps  217.5 ps  1,009.7 ps
pa_trk_chanmem               ``cfg_fetch*``, ``cfg_channel*``,
                             ``cfg_word*``, ``cfg_wdata*``,
                             ``cfg_cmd*``
pa_trk_chanmem to            ``cfg_ack*``, ``cfg_rdata*``,          1,100 ps  1,294 ps  179.2 ps  429.4 ps
pa_trk_ctrl                  ``cfg_config*``, ``cfg_event*``
pa_trk_ctrl to lanes         ``families*``                          500 ps    1,894 ps  274.2 ps  1,386.5 ps
Chip to pa_trk               ``adc*``, APB inputs (``apb_p*``)      733 ps    1,661 ps            633.9 ps
pa_trk to chip               APB outputs (``apb_p*``), ``irq``      1,661 ps  733 ps    305.2 ps
Chip to pa_trk               ``rst_n``                              244 ps    2,150 ps            900.3 ps
============================ ====================================== ========= ========= ========= ==========

Where a boundary has several receivers or drivers, the table gives the worst
of them. The schedule reaches pa_trk_ctrl with 676.9 ps to spare, a channel
memory with 1,082.7 ps and a lane with 1,159.2 ps. Four boundaries carry logic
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
the constraints allow for. pa_trk_code at the slow corner is the closest to
the edge, 26.6 ps below its assumed figure.

=============== ======== ======== ======== ========
Unit            Assumed  Assumed  Median   Median
                BC (ps)  WC (ps)  BC (ps)  WC (ps)
=============== ======== ======== ======== ========
pa_trk_input          85      180     81.1    164.4
pa_trk_lane           75      155     72.5    143.7
pa_trk_chanmem       125      245    115.8    226.0
pa_trk_code          105      210     97.3    183.4
pa_trk_comb           60      110     52.7    106.1
pa_trk_record         55      100     53.4    103.6
pa_trk_ctrl           65      130     65.0    129.1
pa_trk               135      265
=============== ======== ======== ======== ========

pa_trk_chanmem takes 125 ps and 245 ps, near the middle of the medians of
its layouts, while pa_trk keeps 135 ps and 265 ps, deeper than any of its
units.

5 Results
=========

The results below were measured by ``make pnr``, which prints them at its end
from the sign-off log and the equivalence checker's log of each unit. Each
slack is the worst over all paths at that corner on the extracted
parasitics. Cells are the standard cells without fill, decap and tap cells,
and their area comes from the router's cell report. Hold buffers are those
that the flow's hold repair inserted, which the cells include. The layout time
is the wall time of the flow and the sign-off of one unit, on two threads
with up to four units running at once on a shared machine.

The following table gives the results of each unit.

=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
Unit            Setup   Setup   Hold    Hold    Unrouted DRC Equivalence Cells   Cell area  Hold    Macros Layout
                WC (ps) BC (ps) WC (ps) BC (ps) nets                             (µm²)      buffers        time
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
pa_trk_input      278.1   385.1    59.4    26.3        0   0 proved        2,098      270.1     579      6  111 s
pa_trk_lane       194.0   342.7    58.1    21.0        0   0 proved       17,723    2,076.7   2,644      0  151 s
pa_trk_chanmem    128.5   271.5    58.9    22.0        0   0 proved       17,625    1,723.5   1,746     18  219 s
pa_trk_code       305.2   530.9    30.1    11.0        0   0 proved        3,250      333.3     312     16  100 s
pa_trk_comb       275.2   394.3    62.6    24.7        0   0 proved       15,447    1,617.6     750      0  155 s
pa_trk_record     156.2   626.1    59.3    22.4        0   0 proved        6,819      763.4   2,304      1  103 s
pa_trk_ctrl       159.8   281.3    36.5    24.6        0   0 proved        9,660    1,091.5     612      0  106 s
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======

The block holds twelve lanes and three channel memories, so its units add up
to the figures of the following table.

=========================================== ==============
Item                                        Sum of units
=========================================== ==============
Cells                                       302,825
Standard-cell area                          34,166.8 µm²
Hold buffers                                41,523
=========================================== ==============

The standard-cell area stays past the limit of 25,000 µm² of the
specification, which synthesis of the whole block meets (23,177 µm²). The
following table splits the sum, with twelve lanes and three channel
memories, by the names that the flow gives the cells it inserts and with the
area of each cell from its LEF size. Tie cells make up the remaining
151.1 µm² and are not counted as cells. This split and the one of the hold
buffers below were taken once with the router's timer from layouts of the
same flow made before the constraints gave tools that read them once the
slow corner's port latencies (34,410.6 µm² and 44,185 hold buffers in all).
The make target does not print them.

================================================== ========== ============
Cells                                              Count      Area (µm²)
================================================== ========== ============
Cells of synthesis, after sizing                   171,813    23,685.4
Input and output buffers at the unit ports         81,684     6,097.5
Hold buffers                                       44,185     3,628.9
Other repair cells                                 5,740      535.1
Clock tree buffers                                 1,547      312.6
================================================== ========== ============

The hold buffers are split in the following table by the worst hold path
through each buffer at the fast corner.

================================================== ==========
Hold path                                          Buffers
================================================== ==========
Input to flop                                      26,255
Input to output                                    1,490
Flop to output                                     5,253
Flop to flop                                       11,187
================================================== ==========

Most of the area past synthesis therefore sits at the unit ports, which exist
only because the block is laid out unit by unit. The flow buffers every port
of a unit, and in the layouts of the split 32,998 of the 44,185 hold buffers
were on paths from or to a port, where the far flop's clock is only known to
within the range of section 4. The port buffers and the hold buffers together
took 9,726.4 µm² there. A lane alone held 3,379 port buffers (255.9 µm²) and
2,807 hold buffers (233.4 µm²), of which 1,841 were on input paths, and the
current lane holds 2,644 hold buffers. The input paths are repaired
to the same margin of 30 ps as every other path, although they gained hold
between the estimate and the extracted layout in the measurements of
section 4 of the acquisition engine's layout document. The units synthesized
on their own add up to 24,785.8 µm².
The assembled block has not been laid out, so its own count is not known.

Every routed netlist is proved equal to the RTL of its wrapper, with the
memory macros compared at their pins.

6 Lane timing
=============

The lane's path from the code fraction through the carry of the code NCO and
the interval end into the load of the words in force is the worst path of
the block in synthesis (section 1). In the routed lane it keeps +476.1 ps at
the slow corner, timed once with the sign-off's modes outside the make
targets. The lane's worst setup slack at the slow corner is +194.0 ps.
