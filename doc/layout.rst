=======================
Pasilla-ACQ layout
=======================

1 Partition
===========

The default build of pa_top synthesizes to about 100,000 cells, past the
40,000 cells up to which the layout flow takes a block whole, so the block is
laid out unit by unit. Each unit has a flat-port wrapper in ``syn/units/``
that connects its interfaces to ports and adds no logic. Every unit is
synthesized, placed, routed and signed off with the one layout config
``syn/config.mk`` and the one constraint file ``syn/pa_top.sdc``, and its
routed netlist is proved equal to its RTL. ``make pnr`` runs all of it.

The minimal build differs from the default build only in the units that take
a build parameter. The other units are the same netlist in both builds, so the
minimal build lays out only the units in the following table that take a
parameter.

===========  =========================================  ===================
Unit         Build parameters                           Builds laid out
===========  =========================================  ===================
pa_frontend  BLANKING_EN                                default, minimal
pa_code      BOC_DIRECT_EN                              default, minimal
pa_mf        none                                       default
pa_fft       none                                       default
pa_nc        none                                       default
pa_peak      none                                       default
pa_ctrl      PORT1_EN, BOC_DIRECT_EN, BLANKING_EN       default, minimal
===========  =========================================  ===================

Note that pa_top instantiates pa_frontend once in the minimal build and ties
the second sample port of pa_mf to zero, which the unit layouts of pa_mf do
not see. ``UNITS`` and ``LAYOUT_BUILD`` select units and builds, for example
``make pnr LAYOUT_BUILD=minimal UNITS=pa_code``.

2 Clock and corners
===================

The clock ``clk`` has a period of 2,444 ps (409.2 MHz). Setup is checked with
an uncertainty of 50 ps and hold with one of 20 ps. The hold uncertainty
stands for the skew that the clock tree of the assembled block can add
between the two ends of a path. It is taken as the spread of a unit's median
insertion delay from one layout to the next at the fast corner, where hold
binds (20 ps, section 3.1). Paths from and to the ports of a unit take no
hold uncertainty, because the latency range of section 3.1 already covers
that spread (section 3.2). The hold lost between estimated and extracted
parasitics is left to the repair margin of section 4 and is not part of the
uncertainty.

Timing closes at the slow corner (WC, the SS Liberty views of the regular-Vt
cells) and is also checked at the fast corner (BC, the FF views). After
routing, ``syn/signoff.tcl`` times the layout again at both corners on the
extracted parasitics. It fails on negative setup or hold slack, on a signal
net without wires, on a violation in the router's DRC report, and on every
unconstrained endpoint or port without an input or output delay that the
timer's constraint check reports at either corner.

3 Port timing
=============

3.1 Flops beyond the ports
--------------------------

Every port of a unit meets a flop of another unit, or of the surrounding chip,
on the far side. In the assembled block all these flops hang on one balanced
clock tree, so the flop beyond a port sees the same clock insertion delay as
the unit's own flops. The port delays therefore count from the virtual clock
``clk_ports``, whose source latency is the insertion delay of the unit's own
tree.

The insertion delay of a unit changes from one layout to the next, because
its placement does. The assumed figures are the middle of the medians seen in
the unit layouts, and the virtual clock takes each as a range, 20 ps either
way of the fast figure at the fast corner and 40 ps either way of the slow
figure at the slow corner. Every check takes the pessimistic end of the range
of its own corner: setup launches inputs at the late end and captures outputs
at the early end, and hold the reverse.

The tree at the slow corner is about twice as slow as at the fast one, and
one set of constraints holds one latency. The Tcl variable ``timing_corner``
therefore selects the corner (WC or BC) whose range ``syn/pa_top.sdc``
applies. The hold repairs of the layout flow, after the clock tree and after
global routing, and the sign-off read the file once for each corner into a
timing mode of its own, and each corner is timed as a scene of its own mode.
A tool that reads the file once, such as synthesis and the layout steps
before the clock tree, leaves the variable unset and gets the slow corner's
range, because each of them times setup at the slow corner alone. Before the
clock tree is built, ``clk`` carries the figure of the corner as network
latency.

The following table gives the assumed figures of ``syn/pa_top.sdc`` and the
median insertion delays of the registers in the current layouts, as the
sign-off prints them (``make pnr``, lines ``insertion_median``).

===========  ========  ========  ========  ========  ========  ========
Unit         Assumed   Assumed   Default   Default   Minimal   Minimal
             BC (ps)   WC (ps)   BC (ps)   WC (ps)   BC (ps)   WC (ps)
===========  ========  ========  ========  ========  ========  ========
pa_frontend        70       135      67.3     133.9      64.5     127.0
pa_code            80       155      85.8     167.6      80.3     162.1
pa_mf             125       240     138.4     258.1
pa_fft            120       215     116.9     229.4
pa_nc              90       165     101.5     199.2
pa_peak            80       155      76.1     150.3
pa_ctrl            85       165      81.0     159.4      78.7     152.0
===========  ========  ========  ========  ========  ========  ========

Every median of the current layouts lies within the range. pa_nc is the
closest to the edge, 34.2 ps above its figure at the slow corner, and pa_mf
lies 13.4 ps above its figure at the fast one. pa_top keeps 140 ps and 255 ps,
deeper than the figures of any of its units.

3.2 Boundary budgets
--------------------

Each boundary between two units has one allowance, the time from the clock
pin of the driving flop to the port. The receiving unit takes the allowance
as its maximum input delay, and the driving unit takes the period less the
setup uncertainty less the allowance as its maximum output delay. The
driver's share and the receiver's share of a boundary therefore add up to
exactly the period less the setup uncertainty (2,394 ps). A registered
output needs only the flop's clock-to-output time and the wire to the
neighbour, so its allowance is 300 ps and the receiver keeps 2,094 ps for the
logic before its first flop.

For hold, the receiving unit takes the clock of the driving flop at the
early end of the range of section 3.1 and a minimum input delay of 25 ps,
just below the clock-to-output time of the library's flops at the fast
corner. The driving unit must hold its output for 25 ps after the late end of
the range, so its minimum output delay is -25 ps. The receiver's check thus
allows for a driving flop whose clock comes early by up to the half range of
its corner (20 ps at the fast corner and 40 ps at the slow one), and the
driver's check for a receiving flop whose clock comes as late. Between them
the two checks cover the whole range, so the port paths take no hold
uncertainty on top of it (``clk_ports`` to ``clk`` and back, and
``clk_ports`` itself). The ports of pa_top itself meet the
surrounding chip, which gets 30 % of the period on each side, and whose flops
are assumed to have no hold margin of their own (minimum output delay 0 ps).

The budgets of ``syn/pa_top.sdc`` are given in the following table, with the
patterns by which the constraint file names each group of ports. In every row
the driver's and the receiver's shares add up to 2,394 ps.

========================  ==============================================  ==========  ==========
Boundary                  Port patterns                                   Driver      Receiver
========================  ==============================================  ==========  ==========
pa_ctrl to pa_frontend    ``sched*_tag*``, ``sched*_retune*``,            300 ps      2,094 ps
                          ``sched*_start*``, ``*_blank_cfg*``,
                          ``*_taps*``, ``*_ntaps_m1*``
pa_frontend to pa_ctrl    ``sched*_sel*``, ``*_blank_count*``             300 ps      2,094 ps
pa_frontend to pa_mf      ``samples*``                                    300 ps      2,094 ps
pa_ctrl to pa_code        ``writes_*``, ``codewr_*``,                     300 ps      2,094 ps
                          ``preload_request``, ``preload_cfg*``
pa_code to pa_ctrl        ``preload_done``, ``preload_swapped``           300 ps      2,094 ps
pa_code to pa_mf          ``window_slice*``                               300 ps      2,094 ps
pa_mf to pa_code          ``window_read``, ``window_fold_select*``,       300 ps      2,094 ps
                          ``window_advance``, ``window_swap``
pa_ctrl to pa_mf, back    ``pass_*``                                      300 ps      2,094 ps
pa_mf to pa_fft           ``dump_*``                                      300 ps      2,094 ps
pa_fft to pa_nc           ``spectrum_*``                                  300 ps      2,094 ps
pa_nc to pa_peak          ``cells_*``                                     300 ps      2,094 ps
pa_peak to pa_ctrl        ``results_written*``                            300 ps      2,094 ps
pa_peak to pa_ctrl        ``results_head*``, ``results_count*``           900 ps      1,494 ps
pa_ctrl to pa_peak        ``results_pop``                                 1,300 ps    1,094 ps
chip to pa_top            ADC and APB inputs (``adc*``, ``psel`` to       733 ps      1,661 ps
                          ``pprot``, ``apb_p*``)
pa_top to chip            APB outputs and ``irq``                         1,661 ps    733 ps
chip to pa_top            ``rst_n``                                       244 ps      2,150 ps
========================  ==============================================  ==========  ==========

3.3 Paths with logic on both sides
----------------------------------

After the matched filter drives the window strobes and the fold select from
flops, three cross-unit paths carry logic on both sides. They meet at the
result FIFO of pa_peak and the register file of pa_ctrl, and their budgets are
those of the table above.

1. Head and count of the result FIFO (pa_peak to pa_ctrl). In pa_peak the head
   is a mux of the eight FIFO entries and the valid flag a compare of two
   pointers. In pa_ctrl they feed the register read mux, the result interrupt
   and the pop decision.
2. Pop (pa_ctrl to pa_peak). The pop decision in pa_ctrl combines the pop
   command with the head valid flag, and in pa_peak the pop advances the read
   pointer. The path from the FIFO pointers through both units and back is
   one cycle long, so the pop allowance (1,300 ps) covers the head allowance
   (900 ps) and the decision in pa_ctrl.
3. Interrupt (pa_peak to pa_ctrl to the chip). The head valid flag reaches
   ``irq`` through the interrupt enable, so the head allowance and the gates in
   pa_ctrl must fit in the chip's output budget.

The APB completer also answers ``pslverr`` from logic in the access phase, a
path between two ports of pa_top that stays inside pa_ctrl.

All three close with margin at the slow corner. The sign-off timing of the
default build's layouts of ``make pnr`` with the sign-off's modes and scenes,
once and outside the make targets, gives the following slack. The head
of the FIFO leaves pa_peak with 235.1 ps to spare within its 900 ps, and in
pa_ctrl the worst path from the head and count, into the read data register,
keeps 878.7 ps. The pop leaves pa_ctrl with 150.0 ps to spare and the worst
pop path in pa_peak keeps 843.1 ps. ``irq`` keeps 473.7 ps.

4 Repair settings
=================

The stock flow runs with the settings of ``syn/config.mk``. It repairs hold
twice on estimated parasitics, after the clock tree and again after global
routing, to a margin of 30 ps beyond the hold uncertainty, at each corner
against the port latencies of that corner (section 3.1). The margin must
cover the hold that a path repaired to it loses between the estimate and the
extracted parasitics of the sign-off. This loss was measured on the fourteen
unit layouts of the default build and the tracker that had been repaired to
the same margin before the port paths lost their hold uncertainty, by timing
every endpoint on the estimate after each repair and on the routed layout.
The measurement was made once with the router's timer and is not part of
``make pnr``.

The following table gives the largest loss at the fast corner among the
paths that the repair had left within 10 ps of the margin, by kind of path.
At the slow corner, whose port paths were then timed against the fast
corner's port latencies, only input paths came that close, and they lost at
most 4.1 ps. The loss has not been measured again with the latencies of
each corner.

=================  ====================  ====================  ======================
Path               Loss after the clock  Loss after global     Units with the
                   tree (ps)             routing (ps)          largest loss
=================  ====================  ====================  ======================
Flop to flop                       20.7                  24.1  pa_nc
Flop to output                     23.1                  26.5  pa_nc, pa_trk_code
Input to flop                       1.5                  -0.4  pa_frontend
Input to output                     5.3                   3.0  pa_trk_ctrl, pa_ctrl
=================  ====================  ====================  ======================

The margin of 30 ps covers the worst of these losses with 3.5 ps to spare.
Input paths mostly gain hold, because the estimate makes the clock tree at
the fast corner slower than the extracted one (at the median register, by
5.0 ps in the lane and 12.4 ps in pa_nc), but the repair takes the one margin
for every path. Paths into the pins of the memory macros lost more,
up to 74.6 ps from the estimate after the clock tree and 54.5 ps from the one
after global routing (pa_mf). Some flop-to-output paths lost more as well,
up to 49.6 ps and 39.9 ps in pa_trk_code and 39.0 ps from the estimate after
global routing in pa_trk_chanmem. None of these paths had been left within
10 ps of the margin. The margin does not cover such a loss on a path that the
repair leaves at the margin, which the sign-off would then report as negative
slack.

Each corner is a timing mode of its own in the layout steps from the clock
tree on, and ``syn/timing_modes.tcl`` makes the fast corner's mode and scene
first. With the slow corner's first, the tree builder delayed the trees of
pa_code and pa_trk_chanmem toward the late end of the slow corner's port
latency, to 224.6 ps and 306.2 ps at the median register, past the range of
section 3.1. A higher figure would then only have moved the tree with it.

Three of the layouts need more hold buffers than the 20 % of the cells at
which the flow's own repair stops (pa_fft and the tracker's input unit and
record FIFO), so
``syn/repair_hold.tcl`` repairs hold once more after the clock tree with a
limit of 100 %, as many buffers as there are cells.

The pins of a unit take two layers a side (M4 and M6 on the left and right
edges, M5 and M7 on the top and bottom) at one track apart. A tracker channel
memory has about 10,000 ports and a lane about 3,500, more than one layer a
side holds at the default spacing on dies of their size.

5 Results
=========

The results below were measured by ``make pnr``, which prints them at its end
from the sign-off log and the equivalence checker's log of each unit. Each
slack is the worst over all paths at that corner. Cells are the standard
cells without fill, decap and tap cells, and macros the memory macros. The
cell area is the area of those cells in the router's cell report. Hold
buffers are those that the flow's hold repair inserted, which the cells
include. The layout time is the wall time of the flow and the sign-off of one
unit, on two threads with up to four units running at once on a shared
machine.

The following table gives the results of the default build.

=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
Unit            Setup   Setup   Hold    Hold    Unrouted DRC Equivalence Cells   Cell area  Hold    Macros Layout
                WC (ps) BC (ps) WC (ps) BC (ps) nets                             (µm²)      buffers        time
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
pa_frontend        76.9   192.3    57.7    23.5        0   0 proved       10,575    1,364.2   1,137      0  116 s
pa_code            83.8   188.1    62.6    22.6        0   0 proved       11,902    1,551.7   1,868      4  117 s
pa_mf              91.1   187.0    48.0    17.7        0   0 proved       40,574    5,143.4   4,342     45  219 s
pa_fft             68.4   194.1    54.6    11.2        0   0 proved       20,677    2,423.6   7,416      4  143 s
pa_nc              57.8   185.5    73.8    10.7        0   0 proved        5,702      698.9   1,097      4  105 s
pa_peak            88.3   196.6    66.4    21.5        0   0 proved       17,573    2,334.6   2,442      0  121 s
pa_ctrl            73.1   189.0    59.0    20.7        0   0 proved       22,646    2,911.8   3,767      0  148 s
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======

The following table gives the results of the minimal build.

=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
Unit            Setup   Setup   Hold    Hold    Unrouted DRC Equivalence Cells   Cell area  Hold    Macros Layout
                WC (ps) BC (ps) WC (ps) BC (ps) nets                             (µm²)      buffers        time
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
pa_frontend        80.1   191.5    59.2    28.7        0   0 proved       10,076    1,307.4   1,094      0  143 s
pa_code            88.9   196.2    65.0    23.2        0   0 proved       11,728    1,538.3   1,733      4  146 s
pa_ctrl            81.1   190.9    57.2    22.9        0   0 proved       19,329    2,539.9   3,336      0  168 s
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======

The default build holds two front ends and the minimal build one, so the
units of the default build add up to 17,792.4 µm² of standard cells with
23,206 hold buffers, and those of the minimal build to 15,986.1 µm² with
21,460 hold buffers. Counting each unit once, the seven layouts of the
default build hold 129,649 cells.

Every routed netlist is proved equal to the RTL of its wrapper, with the
memory macros compared at their pins.

