==============================
Pasilla-TRK test plan
==============================

1 Testbenches
=============

The tracker is verified at three levels. The top-level testbench
(``dv/trk/tb``) drives ``pa_trk`` through its pins only and compares every
record, refusal, register value and state mask with a transaction-level
reference model written from the interface specification alone. Two unit
testbenches check the units whose arithmetic is hardest to reach from the
pins, each against a model of its own: the lane (``dv/trk/unit/lane``) and
the combiner (``dv/trk/unit/comb``). Bound checkers (``dv/trk/sva``) hold the
handshakes, FIFOs and invariants of every unit and run in every test.

The testbenches are given in the following table.

=================== ============================= ==============================================
Testbench           Device under test             Reference
=================== ============================= ==============================================
``trk``             ``pa_trk``, pins only          Transaction-level model of sections 3 to 6
``trk_lane``        ``pa_trk_lane``                Channel model of sections 4 and 5
``trk_comb``        ``pa_trk_comb``                Combiner model of section 6
=================== ============================= ==============================================

Each README in those folders describes the environment, the checks and the
tests in full. The top-level testbench starts the design from random register
and memory contents drawn from the seed, and every test has a cycle watchdog.

1.1 Stimulus
------------

The RF plant is shared with the acquisition testbench. It sums satellites with
data and pilot components at their relative phase (E1 B and C in phase with
opposite sign, L5 and E5a I and Q in quadrature), secondary codes, data
symbols, BOC(1,1), carrier and code Doppler with ramps, and Gaussian noise at
a set C/N0, and quantizes each port to 4 bits. GPS C/A, GPS L5 and Galileo
E5a primary codes are generated in the testbench from their public
definitions (IS-GPS-200, IS-GPS-705 and the Galileo OS SIS ICD), independently
of the family table, which the host programs from the specification's section
9. Galileo E1 B and C codes are random 4,092-chip memory codes.

1.2 Checks made in every test
-----------------------------

The following checks run in every top-level test:

* every record, bit for bit, matched by channel and sequence number;
* records of a channel in sequence order, and every record of block ``b``
  before any record of block ``b + 1``;
* a missing record only where the channel's LOST bit is set;
* every refusal (pslverr and the ERROR code), and that nothing else is refused;
* register read data, state masks and SAMPLE_COUNT against the model;
* the wait states of section 7.1;
* record latency at the nominal strobe rate against 3,000 cycles, and the
  70-cycle bound after the slot in every case.

2 Invariants
============

The invariants of the architecture are asserted in the bound checkers, as the
following table gives. Those also proved with SymbiYosys are listed in
section 2.1.

============================================================ ===========================
Invariant                                                    Checker
============================================================ ===========================
Every pair of every block reaches the lanes once, in order   ``pa_trk_input_sva``
A bank row is never written while a slot still reads it      ``pa_trk_input_sva``
A channel's state is never read before its last write-back   ``pa_trk_chanmem_sva``
A commit row is written whole in one cycle                   ``pa_trk_chanmem_sva``
A dump register is never overwritten while it is valid       ``pa_trk_lane_sva``
Every dump is taken within 48 cycles, one record a dump      ``pa_trk_comb_sva``
A fetch is granted within 48 cycles, a host access within 64 ``pa_trk_code_sva``
Records leave the FIFO in order, count equals writes less    ``pa_trk_record_sva``
pops, no write when full
APB wait states, one state per channel, command stamps       ``pa_trk_ctrl_sva``
============================================================ ===========================

2.1 Proofs
----------

The proofs below run with ``make formal``, which passes only when each
proof ends in PASS.

============== ============================================ ========================== ========= ========================== ====== ===============
Proof          Property                                     Size                       Depth     Engine                     Result Target
============== ============================================ ========================== ========= ========================== ====== ===============
pa_trk_code    A grant goes only to a requesting source or  12 lanes of 4 sources and  unbounded k-induction of depth 2,    pass   ``make formal``
               the host, and at most one is granted a cycle the host, as built                   smtbmc with bitwuzla
pa_trk_code    A source is granted within 48 cycles of its  As above                   unbounded k-induction of depth 2,    pass   ``make formal``
               request plus one for each host grant                                              smtbmc with bitwuzla
               meanwhile, and within 64 cycles
pa_trk_code    A host access is acknowledged within 63      As above                   unbounded k-induction of depth 2,    pass   ``make formal``
               cycles of its request                                                             smtbmc with bitwuzla
pa_trk_record  A record is dropped only when it finds the   128 records, RAM macro     unbounded k-induction of depth 4,    pass   ``make formal``
               FIFO full without a pop, and each drop sets  kept at one entry                    smtbmc with bitwuzla
               its channel's LOST bit and the overflow flag
pa_trk_record  Records leave in arrival order, each shown   As above                   unbounded k-induction of depth 4,    pass   ``make formal``
               whole in the head window once every record                                        smtbmc with bitwuzla
               before it has been popped
pa_trk_record  COUNT equals accepted records less pops, and As above                   unbounded k-induction of depth 4,    pass   ``make formal``
               while it is above zero the head is missing                                        smtbmc with bitwuzla
               for at most three cycles in a row
pa_trk_input   Each accepted strobe is counted once and     Block buffer as built,     unbounded k-induction of depth 8,    pass   ``make formal``
               fills its own column, row and bank, and each counter free at the start            smtbmc with bitwuzla
               row is written once, in the cycle after its
               eighth strobe, from any count
pa_trk_input   A bank is read only while reads of its full  As above                   unbounded k-induction of depth 8,    pass   ``make formal``
               block are owed, 1,024 a block, and takes no                                       smtbmc with bitwuzla
               row of another block until all are done
pa_trk_chanmem A load takes the state of the channel's last One group of 16 channels,  unbounded k-induction of depth 4,    pass   ``make formal``
               write-back, or zero before the first, and no memories as built                    smtbmc with bitwuzla
               state row is read between a load and its
               write-back
pa_trk_chanmem A COMMIT is written as one row in its own    As above                   unbounded k-induction of depth 4,    pass   ``make formal``
               cycle, and a load takes whole the row of the                                      smtbmc with bitwuzla
               last COMMIT before the lane's last read
pa_trk_stamp   A START, STOP or COMMIT stamped k takes      The lane's control as      unbounded k-induction of depth 4,    pass   ``make formal``
               effect at the load for block k + 1 and never built, block numbers free            smtbmc with bitwuzla
               earlier, by whole block numbers              at the start
pa_trk_stamp   A START taken in block k + 1 arms the        As above                   unbounded k-induction of depth 4,    pass   ``make formal``
               channel when (S - 256 (k + 2)) mod 2^32 <                                         smtbmc with bitwuzla
               2^31 and makes it MISSED otherwise
============== ============================================ ========================== ========= ========================== ====== ===============

The code proof follows one source, chosen freely by the solver, with counters
of its wait and of the host grants meanwhile. The record proof follows one
record chosen the same way, with a shadow count of the records ahead of it.
The proofs assume only the contracts of the interfaces: the host holds its
code RAM access until the acknowledge, records come at most once in four
cycles, and the host pops only a shown head. A lane may drop a request
before its grant, as it does when a slot's fetch window closes, and the
arbiter bounds hold at any request rate, so the rate limits of the
architecture are not assumed. The controller raises PREADY of a code RAM
access in the cycle after the acknowledge, so the host bound keeps PREADY low
for at most 64 cycles. That step was read from the controller's RTL and is
not proved, and the controller's checker asserts the 64-cycle limit in every
test.

The same properties are asserted in the bound checkers in every test:
``a_one_grant``, ``a_grant_requested``, ``a_host_requested``,
``a_lane_bound``, ``a_lane_deadline`` and ``a_host_bound`` of
``pa_trk_code_sva``, and ``a_accept``, ``a_count``, ``a_count_range``,
``a_head_oldest``, ``a_refill_bound``, ``a_lost`` and ``a_overflow`` of
``pa_trk_record_sva``.

The record proof replaces the record RAM macro with a model that stores the
two rows of one entry, chosen freely at the start, and returns free data for
every other row. Any content of the real macro is one behaviour of that
model, so the proof holds for the macro too, and it covers the second-half
buffer, a pop in an arrival cycle and a full FIFO at the full depth of 128.

The input proof starts from the reset state with the sample counter at any
value, chosen by the solver, so the wrap of the 32-bit counter and of the
block number lies within a few strobes of the start. A run started from
reset is one of those starts, so the proof covers it. The cover run
``pa_trk_input_wrap`` (depth 48) reaches a strobe at count 2^32 - 1, its row
write, and a row of block 0 written while reads of block 2^24 - 1 are owed.
The proof follows one strobe, chosen freely, into its row and counts the
reads owed to each bank. It also shows that the reads of every block end
before the next block is full, which holds at the design's processing offset
of 4 cycles. The bank contents are not part of the properties, so the
register file model is read as it is.

The channel memory proof drives the schedule with gaps of 64 cycles in slot
order. The first gap after reset loads slot 0 and writes nothing back, as the
sample input makes it, and the time between gaps is left free down to one
cycle, so the 256 processing cycles of a slot are not assumed. The lanes'
state, the host port and the commands are free inputs, and one channel,
chosen freely, is followed. The cover run ``pa_trk_chanmem_commit`` (depth
32) reaches a load of a valid commit and a COMMIT in the lane's last read
cycle. A load after a write-back lies more than 200 cycles from reset and is
not reached by a cover.

The stamp proof runs the lane's control with its own state fed back at every
load, as the channel memory returns it, and with the run and commit rows
that the channel memory proof shows. The channel is loaded once for every
block in order, and commands are stamped with a filling block from one block
before the next load's block to one after it, so block numbers and stamps
wrap within the proof. A START is issued only when no START or STOP waits
for its block, as the states of the interface specification require. The
reference counts whole blocks from each stamp and never uses its 4 bits. The
cover run ``pa_trk_stamp_wrap`` (depth 8) reaches starts across the wrap of
the block number and of the stamp, and at both edges of the START window.

Each proved property is also asserted in a bound checker in every test:
``a_count``, ``a_row_write``, ``a_row_position``, ``a_row_pairs``,
``a_read_owed`` and ``a_write_after_reads`` of ``pa_trk_input_sva``, and
``a_load_state``, ``a_state_read_after_write_back``,
``a_commit_write_whole`` and ``a_load_commands`` of ``pa_trk_chanmem_sva``.
The due test and the window are applied inside the lane, so
``pa_trk_ctrl_sva`` checks their outcome from the channel states with whole
block numbers instead: ``a_missed_window``, ``a_running_window``,
``a_stopping_end`` and ``a_stopping_held``. No checker compares a COMMIT's
first interval with its stamp, which the testbench's model checks in every
record.

3 Corner cases
==============

The corner cases of the architecture and the design review are covered as the
following table gives.

============================================================ ==========================================
Corner case                                                  Test
============================================================ ==========================================
Start at the first and the last sample of block k + 2,       ``start_edges``
start at the last sample of block k + 1 (missed)
Interval ending on the first and the last sample of a        ``stamps``
block, in slot 0 and slot 3, records in block order
Slot-3 interval ending on sample 255 of block b before a     ``block_edges``
slot-0 interval ending on sample 0 or 10 of block b + 1, and
the mirror cases at both ends of one block and across an
edge, records in block order (TR-2)
Commit in the block of an interval boundary, two commits     ``commits``
before one takes effect
Commits aimed at every cycle of a group's gap (TR-1)         ``commit_gaps``
Commands in the last cycle before a block fills and the      ``stamps``
first after, on channels of every slot (TR-3)
4,092-chip memory code wrapping inside a word                ``signal_e1``, ``trk_lane:memory``
10,230-chip L5 code across the short cycle of register A     ``signal_l5``, ``trk_lane:l5``
100-chip secondary code wrapping across a word               ``signal_e5a``, ``trk_lane:secondary``
All 48 channels ending an interval in one block              ``mixed48``
Record FIFO full with the host popping                       ``fifo_full``
STOP, START refused while STOPPING, START when IDLE          ``stop_start``
STOP accepted before a missed start is detected: STOPPING,   ``stop_missed``
then IDLE, no MISSED state or interrupt
Sample index past 2^32 and SEQ past 2^16 in a lane, with     ``trk_lane:wraps``
starts, STOPs and commits stamped around the wrap
Twelve memory-coded channels started together (TR-4)         ``memory_start``
Twelve memory-coded channels in slot 0 started together with ``late_tap_start``
the late tap before S (TR-4)
Every component starting a word and an epoch in one cycle,   ``fetch_burst``
with code RAM writes (TR-6)
A word and a secondary chip asked by every component in one  ``fetch_burst48``
cycle, 48 requests a slot (TR-6)
C/A with N = 32 at -10 kHz, from START and a commit (TR-5)   ``long_interval``
A commit of N = 32 after an interval of N = 1, then a STOP   ``long_commit``
inside the 32 ms interval
Sums driven into saturation (TR-5)                           ``acc_saturation``, ``trk_lane:saturation``
Full-scale negative sums at every rotation (TR-6)            ``trk_comb:negative``, ``saturation``
Code RAM write beside running channels                       ``signal_e1``, ``fetch_burst``
Reset in mid-traffic, access in the first cycle after reset  ``reset``
Reset of one cycle after a block's last strobe, 200 to       ``reset_one_cycle``
1,040 cycles after it and while a POP refills the RECORD
window, with 48 channels running and an access after each
Reset of one cycle while the dumps of an interval end wait   ``reset_dump_wait``
for the combiner
Strobes less than five cycles apart, pauses                  ``rate``
Start from random state                                      every test (``TB_DUT_trk``)
============================================================ ==========================================

3.1 Cover points
----------------

The corner cases above are marked by cover points, which ``make coverage``
counts over the merged runs of the test list (Pasilla code coverage,
section 3).
Every cover point must be hit at least once. The covergroups of
``dv/trk/tb/pa_trk_tb_coverage.svh`` are declared in the top-level
testbench module, because the coverage data names a covergroup inside a class
differently from its source. They are sampled once at the end of every
top-level test, from the runs, commands and commits that the model kept and
from the records that the scoreboard took. A reset empties the model, so a
test with resets contributes only what followed the last one. A command's
edge is found from the strobe cycles that the testbench recorded: it is
before the fill when it completes in the cycle of the strobe that fills its
block, and after the fill when it completes in the cycle after that strobe.

The covergroups are given in the following table.

===================== ================= ===============================================================
Covergroup            Cover point       Bins
===================== ================= ===============================================================
pa_trk_tb_start_cg    cp_signal         GPS C/A, GPS L5, Galileo E5a and Galileo E1 channels started
pa_trk_tb_start_cg    cp_lead           S less the first sample of block k + 2, for a START stamped
                                        k: 0 and 255 (first and last sample of block k + 2) and -1
                                        (last sample of block k + 1, missed)
pa_trk_tb_start_cg    cp_n              N = 1, 2 to 31 and 32
pa_trk_tb_start_cg    cp_rotation       rotation of 0, 90, 180 and 270 degrees
pa_trk_tb_start_cg    cp_combine        combining off and on
pa_trk_tb_edge_cg     command_edge_slot START, STOP and COMMIT before and after a fill, on a channel
                                        of each slot, crossed (24 bins, beside the 9 bins of the
                                        crossed cover points)
pa_trk_tb_commit_cg   cp_replaced       a commit replaced by the next before any interval began
                                        between their first blocks
pa_trk_tb_commit_cg   cp_stamp_block    an interval boundary in the block that the commit is stamped
                                        with
pa_trk_tb_commit_cg   cp_next_block     an interval boundary in the first block that the commit
                                        applies to
pa_trk_tb_commit_cg   cp_n              N = 1 and N = 32 committed
pa_trk_tb_record_cg   position_slot     a last sample at the first and at the last sample of a block,
                                        on a channel of slot 0 and of slot 3, crossed (4 bins, beside
                                        the 4 bins of the crossed cover points)
pa_trk_tb_record_cg   flags             OUT_SAT and COMB_SAT set, s = +1 and s = -1
pa_trk_tb_block_cg    cp_records        48 records of intervals that end in one block
===================== ================= ===============================================================

The cover properties of the bound checkers are given in the following table.
A checker bound in several instances gives one cover point for each property.

=================== ============================ ==============================================
Checker             Cover property               Condition
=================== ============================ ==============================================
pa_trk_input_sva    cover_back_to_back           a block processed right after the one before
pa_trk_input_sva    cover_idle_between_blocks    lanes idle after a block, the next not full
pa_trk_input_sva    cover_rate_error             a strobe less than five cycles after the last
pa_trk_input_sva    cover_write_in_slot_3        a buffer row written while slot 3 is processed
pa_trk_chanmem_sva  cover_slow_access            a host access that waits out the lanes' reads
pa_trk_chanmem_sva  cover_fetch_across_lanes     a START's configuration fetch that waits out
                                                 the lanes' reads
pa_trk_chanmem_sva  cover_commit_at_load         a COMMIT written in a lane's load cycle (TR-1)
pa_trk_chanmem_sva  c_commit_first_gap_cycle     a COMMIT written in the first gap cycle (TR-1)
pa_trk_chanmem_sva  c_commit_last_gap_cycle      a COMMIT written in the last gap cycle (TR-1)
pa_trk_chanmem_sva  c_commit_at_row_read         a COMMIT written to the commit row that a lane
                                                 reads in the same cycle (TR-1)
pa_trk_chanmem_sva  cover_event                  a channel's start or miss reported to control
pa_trk_lane_sva     c_interval_end               an interval end
pa_trk_lane_sva     c_fetch_dropped              a request still open when the fetch window
                                                 closes at the gap
pa_trk_lane_sva     c_dump_at_load               a dump waiting at the next channel's load
pa_trk_lane_sva     c_sample_count_wrap          sample 2^32 - 1 processed
pa_trk_lane_sva     c_sequence_wrap              a dump of SEQ 65,535 taken
pa_trk_lane_sva     c_saturated_dump             a dump with saturated sums taken (TR-5)
pa_trk_code_sva     c_host_write_in_burst        a host write granted while 12 or more lane
                                                 sources request (TR-6)
pa_trk_code_sva     c_every_source_requests      all 48 sources requesting in one cycle (TR-6)
pa_trk_comb_sva     c_negative_rotation_0 to     a data sum that rounds to -32,768 or below taken
                    c_negative_rotation_270      at each rotation, four points (TR-6)
pa_trk_comb_sva     c_accumulator_saturated      a dump with saturated sums taken (TR-5)
pa_trk_ctrl_sva     c_start_while_stopping       a START to a STOPPING channel
pa_trk_record_sva   c_pop_when_full              a pop with 128 records in the FIFO
pa_trk_record_sva   c_record_dropped             a record that finds the FIFO full
=================== ============================ ==============================================

``make coverage`` leaves out long_interval and acc_saturation, which take
about half an hour each in the coverage model (``dv/trk/tests.mk`` gives
their figures). A commit of N = 32 is therefore marked by long_commit and
saturated sums by the lane's unit test saturation, and no covergroup bin
follows a record with ACC_SAT set.

4 Running the tests
===================

``make test`` runs every unit and top-level test listed in
``dv/trk/tests.mk`` and ``dv/trk/unit/*/tests.mk``, beside those of the
acquisition engine. One test runs with
``make build/test/trk.<test>.<seed>.default/status``. The top-level tests
simulate between 35,000 and 16 million cycles each, and the tracker
simulates about 50,000 cycles a second with its checkers bound.

4.1 Gate-level runs
-------------------

``make gl`` synthesizes pa_trk and runs its netlist in the gate-level
testbench ``dv/trk/gl/tb_trk_gl.sv``, beside the runs of the acquisition
engine. The testbench sees only the ports of pa_trk and shares the harness,
host, plant, model and scoreboard of the top-level testbench. The netlist runs
with the ASAP7 cell models without timing, and every flop and macro word
starts unknown. The bound checkers are not part of these runs, because the
netlist keeps no unit hierarchy. In both tests pready, pslverr and irq must
be known at every rising edge after reset, pready must be low in reset after
the first reset edge, and a read that returns an unknown bit fails.

The runs are given in the following table. The times are the wall-clock
times of the simulator alone, as the targets print them, from one run of
``make gl`` on a shared machine with a load average of 25 to 35 on eight
cores. That whole run, with the synthesis of all three netlists at
THREADS=3, took 23 minutes.

========= ============ ========================================================== ========= ======
Test      Target       Stimulus and checks                                        Cycles    Time
========= ============ ========================================================== ========= ======
x_start   gl-reset     reset from unknown values, ID read in the first cycle      4,222     18 s
                       after reset, the state masks, STATUS, THRESHOLD,
                       IRQ_ENABLE, IRQ_STATUS and ERROR zero, the record head of
                       the empty FIFO and all 768 channel words zero, irq low
                       after 1,000 idle cycles
smoke     gl-test      the top-level test smoke unchanged, a C/A channel on port  1,238,829 755 s
                       0 and an E5a channel with combining on port 1, 6 records
                       compared bit for bit with the model
========= ============ ========================================================== ========= ======

5 Not yet covered
=================

The following are not covered by any test:

* the sample counter wrapping past 2^32 and a sequence number past 2^16 at
  the top level. ``trk_lane:wraps`` runs one lane across both wraps, with its
  schedule started 42 blocks before the wrap and SEQ written near 2^16 into
  the stored state;
* proofs of the invariants of section 2 that section 2.1 does not list;
* the assembled block's layout, since ``make pnr`` lays the tracker out unit
  by unit (see the tracker's layout document).

The coverage run leaves out acc_saturation and long_interval (section 3.1),
so its figures hold no top-level record with ACC_SAT set. Both tests run in
``make test``.
