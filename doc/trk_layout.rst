=======================
Pasilla-TRK layout
=======================

1 Synthesis
===========

pa_trk is synthesized at the slow corner of the ASAP7 regular-Vt cells with
the one constraint file ``syn/pa_top.sdc``, as the acquisition engine is
(``make synth``, reports in ``build/synth/trk/``). The clock has a period of
2,444 ps and an uncertainty of 50 ps. The block's ADC, APB and interrupt ports
meet logic of the surrounding chip, which gets 30 % of the period on each
side, and the port delays count from the virtual clock ``clk_ports``. The
block has not been laid out, so it takes the insertion delays that pa_top
assumes (140 ps at the fast corner and 255 ps at the slow one, with a range
of 20 ps and 40 ps either way).

The results of ``make synth`` are given in the following table. The worst
path runs in each lane from the code fraction through the carry of the code
NCO and the interval end into the load of the words in force, and it has less
than the 150 ps that the design aims to keep in the layout estimate (see the
known issues).

================================================ ==============================
Item                                             Result
================================================ ==============================
Cells                                            166,753
Registers                                        30,516
Standard-cell area                               23,103 µm² (limit 25,000 µm²)
Macros                                           60 fakeregfile_32x46, 16
                                                 fakeram7_256x32, 1
                                                 fakeram7_256x256
Macro bits                                       284,928 (limit 327,680)
Worst setup slack, ideal clocks                  +59.6 ps (lane words in force)
Worst setup slack, layout estimate               +50.8 ps (lane code phase into the words in force)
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
whole, so it will be laid out unit by unit, as the acquisition engine is. The
units are given in the following table. The twelve lanes are one netlist, and
the three channel memories differ only in the channel numbers that their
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

Each unit will get a flat-port wrapper in ``syn/units/`` that connects its
interfaces to ports and adds no logic, and it will be synthesized, placed,
routed and signed off with the one layout config ``syn/config.mk`` and the one
constraint file. Each boundary between two units will take one allowance from
the clock pin of the driving flop to the port, as section 3.2 of the
acquisition engine's layout document gives: 300 ps behind a registered output,
and more where logic sits on both sides. The boundaries with logic on both
sides are known from the unit designs and are given in the following table.

============================================ ============================================
Boundary                                     Logic on both sides
============================================ ============================================
pa_trk_chanmem to pa_trk_lane, load data     Macro read data through one gate, captured
                                             by the lane on its load strobe
pa_trk_lane to pa_trk_code, fetch requests   Combinational grant in the arbiter, back to
                                             the lane's request registers
pa_trk_code to pa_trk_lane, fetch data       Macro read data, registered by the lane
============================================ ============================================

None of this has been run. Hold timing, the insertion delays of the unit
layouts and the assembled block's port budgets are open (see the known
issues).
