=======================
Pasilla-ACQ layout
=======================

1 Partition
===========

The default build of pa_top synthesizes to about 103,000 cells, past the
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
binds (20 ps, section 3.1). The hold lost between estimated and extracted
parasitics is left to the repair margin of section 4 and is not part of the
uncertainty.

Timing closes at the slow corner (WC, the SS Liberty views of the regular-Vt
cells) and is also checked at the fast corner (BC, the FF views). After
routing, ``syn/signoff.tcl`` times the layout again at both corners on the
extracted parasitics and fails on negative setup or hold slack, on a signal
net without wires or on a violation in the router's DRC report.

3 Port timing
=============

3.1 Flops beyond the ports
--------------------------

Every port of a unit meets a flop of another unit, or of the surrounding chip,
on the far side. In the assembled block all these flops hang on one balanced
clock tree, so the flop beyond a port sees the same clock insertion delay as
the unit's own flops. The port delays therefore count from the virtual clock
``clk_ports``, whose source latency is the insertion delay of the unit's own
tree. A latency in an SDC file cannot differ by corner, while the tree at the
slow corner is about twice as slow as at the fast one. The virtual clock takes
the fast corner's figure, where hold binds, and every maximum port delay is
moved by the difference to the slow corner's figure, where setup binds.
Before the clock tree is built, ``clk`` carries the slow corner's figure as
network latency.

The insertion delay of a unit changes from one layout to the next, because
its placement does. The assumed figures are the middle of the medians seen in
the unit layouts, and the virtual clock takes each as a range, 20 ps either
way at the fast corner and 40 ps at the slow one. Every check takes the
pessimistic end of the range: setup launches inputs at the late end and
captures outputs at the early end, and hold the reverse.

The following table gives the assumed figures of ``syn/pa_top.sdc`` and the
median insertion delays of the registers in the current layouts, as the
sign-off prints them (``make pnr``, lines ``insertion_median``).

===========  ========  ========  ========  ========  ========  ========
Unit         Assumed   Assumed   Default   Default   Minimal   Minimal
             BC (ps)   WC (ps)   BC (ps)   WC (ps)   BC (ps)   WC (ps)
===========  ========  ========  ========  ========  ========  ========
pa_frontend        70       135      63.9     124.0      68.2     134.6
pa_code            95       180     103.8     205.5     105.8     208.4
pa_mf             125       240     111.1     207.2
pa_fft            140       255     119.0     215.1
pa_nc             110       205      90.0     165.0
pa_peak            80       155      77.7     155.0
pa_ctrl            85       165      85.3     171.5      75.7     149.1
===========  ========  ========  ========  ========  ========  ========

The medians moved from those of the layouts made before hold had its own
uncertainty, by up to 40 ps at the slow corner. pa_fft at the fast corner lies 21.0 ps below its assumed figure, 1.0 ps outside the
range, and pa_nc lies on the edge of the range at both corners. The sign-off
passes with the assumed figures, and they have not been set again.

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

For hold, the receiving unit carries the hold uncertainty of the boundary.
Its minimum input delay is 25 ps, just below the clock-to-output time of the
library's flops at the fast corner, and the driving unit must only deliver
that time, so its minimum output delay is -5 ps (the hold uncertainty less
25 ps). The ports of pa_top itself meet the surrounding chip, which gets 30 %
of the period on each side, and whose flops are assumed to have no hold
margin of their own.

The budgets of ``syn/pa_top.sdc`` are given in the following table, with the
patterns by which the constraint file names each group of ports. In every row
the driver's and the receiver's shares add up to 2,394 ps. The maximum delays
in the constraint file add the shift of section 3.1 to these shares.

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
default build's layouts (``make pnr``) gives the following slack. The head
of the FIFO leaves pa_peak with 217.8 ps to spare within its 900 ps, and in
pa_ctrl the worst path from the head and count, into the read data register,
keeps 708.5 ps. The pop leaves pa_ctrl with 119.4 ps to spare and the worst
pop path in pa_peak keeps 785.0 ps. ``irq`` keeps 507.4 ps.

4 Repair settings
=================

The stock flow runs with the settings of ``syn/config.mk``. Hold is repaired
to a margin of 30 ps beyond the hold uncertainty on estimated wires and
clock trees, because the extracted layout after detailed routing loses up to
about 30 ps of hold at the fast corner, most of it in the clock tree. Every
flop-to-flop path of a unit is therefore repaired to 50 ps of hold slack in
the estimate, where it was 85 ps while hold took the setup uncertainty.

Seven of the layouts need more hold buffers than the 20 % of the cells at
which the flow's own repair stops (pa_fft, pa_peak, pa_ctrl of both builds,
and the tracker's input unit, lane and record FIFO), so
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
unit, on three threads with two units running at once on a shared machine.

The following table gives the results of the default build.

=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
Unit            Setup   Setup   Hold    Hold    Unrouted DRC Equivalence Cells   Cell area  Hold    Macros Layout
                WC (ps) BC (ps) WC (ps) BC (ps) nets                             (µm²)      buffers        time
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
pa_frontend        72.1   231.8    36.9    26.1        0   0 proved       10,900    1,388.3   1,484      0  255 s
pa_code            98.1   261.6    52.0    18.6        0   0 proved       12,309    1,583.6   2,315      4  256 s
pa_mf              88.2   285.8    57.3    15.7        0   0 proved       47,531    5,832.6   7,744     45  424 s
pa_fft             93.4   291.3    74.6    11.6        0   0 proved       22,533    2,587.1   9,126      4  296 s
pa_nc              61.2   257.8    74.1     7.1        0   0 proved        6,333      752.1   1,794      4  215 s
pa_peak            98.5   256.7    53.5    20.4        0   0 proved       18,494    2,404.1   3,454      0  233 s
pa_ctrl            58.3   225.4    59.2    21.0        0   0 proved       23,053    2,942.2   4,161      0  272 s
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======

The following table gives the results of the minimal build.

=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
Unit            Setup   Setup   Hold    Hold    Unrouted DRC Equivalence Cells   Cell area  Hold    Macros Layout
                WC (ps) BC (ps) WC (ps) BC (ps) nets                             (µm²)      buffers        time
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======
pa_frontend        89.4   241.6    42.2    25.0        0   0 proved       10,302    1,325.4   1,323      0  222 s
pa_code            93.5   260.0    59.6    20.3        0   0 proved       12,241    1,578.6   2,281      4  211 s
pa_ctrl            73.0   207.4    48.6    23.1        0   0 proved       20,078    2,596.7   4,075      0  236 s
=============== ======= ======= ======= ======= ======== === =========== ======= ========== ======= ====== ======

The default build holds two front ends and the minimal build one, so the
units of the default build add up to 18,878.3 µm² of standard cells with
31,562 hold buffers, and those of the minimal build to 17,076.6 µm² with
29,797 hold buffers. Counting each unit once, the seven layouts of the
default build hold 141,153 cells, where they held 180,260 while hold was
checked with the setup uncertainty of 50 ps and repaired to a margin of
35 ps.

Every routed netlist is proved equal to the RTL of its wrapper, with the
memory macros compared at their pins.

