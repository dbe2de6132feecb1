==============================
Pasilla-ACQ test plan
==============================

1 Testbench
===========

The top-level testbench drives ``pa_top`` through its pins only and checks
everything that the interface specification makes visible there. Its expected
values come from a transaction-level reference model written from the
specification alone. One monitor looks inside the design, at the interface that
carries the final cells of a pass into the peak search, so that all 16,384 cells
of every pass are compared and not only the four peaks of the report.

The parts of the testbench are given in the following table.

======================= ===================== ==================================================
Part                    File                  Function
======================= ===================== ==================================================
Top level               tb_top.sv             Design instance, cell monitor, probes, test selection
FFT read probe          pa_tb_fft_probe.sv    Dump rows in the cycle of an interval's last read
Shared top parts        pa_tb_harness.svh     Clock, pins, ADC drivers, bus monitor, watchdog
Testbench pins          pa_tb_bus_if.sv       APB and reset pins that the host drives
APB host                pa_tb_host.svh        Transfers, loading, job submit, abort, report reader
Tests                   pa_tb_tests.svh       One task per test, with shared helpers
More tests              pa_tb_tests_more.svh  Mixed modes, grids, collisions, overrun, reset timings
Limit tests             pa_tb_limits.svh      Transfers held across a reset, short partials
Full-size corners       pa_tb_corners.svh     Tiered code and BOC side peaks at 1.023 Mcps
Cover points            pa_tb_coverage.svh    Covergroups of jobs, reports, refusals and collisions
Utilities               pa_tb_util.svh        Error log, random numbers, sample streams, blanking
Codes                   pa_tb_codes.svh       GPS C/A, random and tiered codes
Plant                   pa_tb_plant.svh       Satellites, noise, quantizer, interference bursts
Job                     pa_tb_job.svh         Job fields, register words, decoded reports
Reference model         pa_tb_model.svh       Front end, schedule, filter, FFT, accumulation, peaks
Monitor and scoreboard  pa_tb_scoreboard.svh  Cell capture, report and cell comparison
Model self-check        pa_tb_selfcheck.svh   Checks of the model that need no design
======================= ===================== ==================================================

1.1 Stimulus
------------

Each port is driven with one strobe every fifth cycle. The plant sums the
satellites of a port (a spreading code, a chip rate with its code Doppler, a
carrier Doppler, a power given as C/N0 in dB-Hz, and an optional sine-phased
BOC(1,1) subcarrier), complex Gaussian noise of unit variance per component and
pulsed interference bursts (start, length, amplitude). The sum is quantized to
4 bits with a fixed step of 0.4, so that noise spans about 2.5 LSB, as a
receiver's AGC would hold it. The plant can keep the unquantized samples and
write any range of them to a text file for the floating-point model.

Every strobe that the design counts is recorded with its input index ``k`` and
its cycle. The model works only from these recorded samples.

1.2 Reference model
-------------------

The model replays a job from its own time base. The START of a job's pass 0 is
the index of its first selection, and with the resampler phase starting at
0x8000_0000 and the code word ``W_0`` of pass 0 the first selected group is
``m1 = ceil(2^31 / W_0) - 1``. The job's first input sample is therefore
``START - (m1 + 1) 2^PRESUM + 1``. From there the model runs the blanking,
carrier wipe-off, pre-sum, resampler and FIR of section 3 sample by sample,
with the word changes of section 3.8 at interval ends. A later pass is replayed
from the START of its report, which must be a selection of the job at an
interval boundary after the end of the pass before. Every START is first held
against the limits of section 1.3. The model then forms the
filter sums with saturation, the dumps, the FFT with the exact stage list and
twiddle rounding of section 3.11, the magnitudes and accumulation of section
3.12, and the peaks and noise of section 3.13.

1.3 Checks made in every test
-----------------------------

Every report read from the result FIFO is compared field by field with the
model: TAG, SEQ, PORT, PASS, LAST, ABORTED, the four flags, NPEAKS, the four
peaks, NOISE, START and BLANKED. The cells captured for the pass are compared
one by one. The sequence number must step by one from job to job and the pass
number by one within a job. Each report must be seen in the FIFO within 20,000
cycles of the strobe of its pass's last selection, measured by polling STATUS
every few cycles, so the measured latency is never below the true one. An
aborted report must carry no peaks, a zero NOISE and BLANKED, and a START
within one selection spacing of the abort. Where a test places a satellite,
the top peak must lie within one hypothesis and one bin of the position that
the plant's geometry gives.

The START of every pass is held against limits that the scoreboard computes
itself, from the submits and pops seen on the APB pins and one result entry
for each earlier report. The input sample ``j = 0`` that the START of pass 0
implies must be a strobe after the submit, after the strobe of the previous
job's last selection or end token on either port and, with eight entries
taken, not before the pop that freed one. It must come at most 1,204 cycles
after the latest of these (1,200 to the start and four to the next strobe),
and the model then checks that START is its first selection. A later pass must
start with the selection after the pass before when an entry was free at that
pass's last selection, give or take 8 cycles, and the pass before lasted at
least 1,200 cycles. A pass held for an entry must start at a boundary that
section 6.4 targets from the freeing pop, and no later than the first target
that leaves 1,200 cycles for the window load.

An overrun report (section 9 of the interface specification) is accepted with
its flag, and must then carry no peaks and a zero NOISE, with START and BLANKED
as the model gives them. Its cells are not compared, and its saturation flags
are not checked, because the specification leaves them undefined. The model
still replays the pass, so that the passes after it stay in step.

A test ends with the line ``TEST name PASSED`` or ``TEST name FAILED (n
errors)``, and a failed test ends the simulation with a fatal error. A cycle
watchdog fails a test that hangs.

2 Features and tests
====================

The features of the interface specification and the tests that cover them are
given in the following table. A cover point is a condition that the test
reaches and checks. The covergroups of section 2.1 collect the main ones.

=============================== ===================== =========================================================
Feature                         Test                  Cover points
=============================== ===================== =========================================================
Reference model                 model_selfcheck       C/A codes of PRN 1 to 10, FFT within 3 of a direct DFT,
                                                      partial lengths for P = 8 to 16, rounding, peak rules,
                                                      strong satellite found in BPSK(10) and direct BOC
Reset values and ID             smoke_regs            ID per build, STATUS, IRQ, ERROR, RESULT and port
                                                      registers after reset, pready low during reset
Bus timing and strobes          smoke_regs            one wait state on reads, none on writes, pstrb on
                                                      read-write registers, commands need byte 0
Access in the first cycle       smoke_regs,           APB read and ADC strobe in the first cycle with rst_n
                                reset_mid_pass        high, the strobe counted as index 0
Interrupt                       smoke_regs,           ERROR set and cleared by W1C, JOB_DONE after LAST,
                                bpsk10_single         irq follows enables
Single pass                     bpsk10_single         P = 13, K = 2, L = 10,230, report latency
Back-to-back jobs               back_to_back_jobs     P 13 then 16, different shifts, X, tags, code buffers
                                                      and tap banks, both checked cell by cell
Errors                          errors                every code of section 8, QUEUE_FULL before ABSENT and
                                                      RANGE, refused read returns zero, FLUSH with a
                                                      running job, buffer and bank freed after the job
Result FIFO full                host_backpressure     STATUS.HELD with RESERVED = 8, held pass starts at a
                                                      later interval boundary, satellite still found
First pass held                 first_pass_held       queued job waits for an entry, pass 0 at n = 0 with a
                                                      tiered code
Abort                           abort_queued,         abort mid-pass with a job queued, ABORT_SEQ for a
                                abort_burst           queued job, four aborts during one FFT run
Reset in mid-pass               reset_mid_pass        reset with a job running and one queued, clean start
Dump clipping and cell limit    strong_signal         DUMP_CLIP set and reproduced, NC_SAT from the magnitude
                                                      clamp alone (one interval, no magnitude shift)
Second port                     second_port           job on port 1, strong decoy on port 0; ABSENT in the
                                                      minimal build
Direct BOC(1,1)                 boc_direct            six samples a chip, side peaks inside X = 3; ABSENT in
                                                      the minimal build
Side-band BOC(1,1)              sideband              lobes alternate over K = 2 at the BPSK(10) rate, BOC
                                                      satellite found
Blanking                        blanking              threshold and hold, BLANKED, BLANK_COUNT; bursts pass
                                                      unblanked in the minimal build
C/A then direct BOC on one port ca_then_boc           GPS C/A at BPSK(1) with pre-sum 8, P = 10 and a 16-tap
                                                      1 MHz bank, then an E1-like 4,092-chip direct-BOC job
                                                      at 6.138 Msps, P = 14, on the other bank; BANK_BUSY for
                                                      the running and the queued job's bank with the bank
                                                      read back unchanged, the first bank free once the
                                                      second job runs; ABSENT in the minimal build
Filter-sum saturation           boc_saturation        direct BOC, four periods of 4,092 chips at P = 8
                                                      accepted, an 83 dB-Hz satellite sets ACC_SAT with the
                                                      model agreeing; the minimal build sees ABSENT and runs
                                                      four periods of 10,230 chips in BPSK(1) mode instead
Pre-sum above 1                 presum_ca             two GPS C/A satellites, pre-sum 4 with 12 taps (P = 11)
                                                      and pre-sum 2 with 24 taps (P = 12, K = 2)
Code and Doppler grid           grid_steps            two code steps by two Doppler steps with CARR_STEP,
                                                      CDOPP_START and CDOPP_STEP set, passes in order and back
                                                      to back, satellites found in passes 1 and 2
Peak count                      sparse_peaks          noise rounded to zero, passes with none, one and two
                                                      satellites report one, two and three peaks, X = 15
Same-cycle requests             collisions            the rules of section 8 swept over the cycles around
                                                      each event (section 2.2)
Short intervals                 overrun_short         OVERRUN on passes of a 1,023-chip code at the BPSK(10)
                                                      rate, K = 5 side-band job aborted in pass 2, K = 1 passes
                                                      back to back, a normal job after them
Reset at each activity          reset_each_build      reset at a partial dump, during an FFT and during the
                                                      peak search, each with a read or write and strobes in
                                                      the first cycle and a job checked afterwards
Transfer held across a reset    reset_held_access     CODE0 write whose access phase meets rst_n low for 1 to
                                                      4 cycles, held until pready, then a job on the new
                                                      word; a read whose second access cycle starts a reset
                                                      of 1 to 4 cycles; pready low in every reset cycle
Short partials                  partials_two,         BPSK(10) at the RATE limit with one tap of 1 and
                                partials_two_half,    P = 16 on port 0, strobes on both ports: L = 16 (two
                                partials_four         samples a partial), 20 and 32, one pass of one
                                                      interval checked cell by cell
Short partials, sustained       partials_sustained    L = 32, P = 16, K = 16, 16 code steps at RATE
                                                      0x4100_0000 plus a code Doppler of 2^20 (one sample
                                                      every 19.63 cycles), then a job of 4,092 chips
One sample a partial            partials_one          RANGE for L = 15 and for P = 17, either of which
                                                      would leave partials of one sample
Dump row at the FFT's last read fft_row_at_last_read  L = 40, P = 16, K = 2, 16 code steps at one sample
                                                      every 19.63 cycles, reports popped as they arrive;
                                                      overrun passes, and a dump row in the cycle of the
                                                      last read of an interval (P = 16, h = 1023), which a
                                                      bound probe counts and the test requires
=============================== ===================== =========================================================

2.1 Covergroups
---------------

The covergroups of ``pa_tb_coverage.svh`` are declared in the testbench module,
because the coverage data names a covergroup inside a class differently from
its source. They are sampled once when a test passes, from every accepted job,
every report read and every refusal code read, and from the collision trials
as they run. Their bins are given in the following table, and every bin must
be hit in the merged coverage of the test list.

==================== ============== ====================================================
Covergroup           Cover point    Bins
==================== ============== ====================================================
pa_tb_job_cg         cp_mode        BPSK(10), BPSK(1), direct BOC, side-band BOC
pa_tb_job_cg         cp_npart       P = 8 to 16, one bin each
pa_tb_job_cg         cp_intervals   K = 1, 2 to 4, 5 or more
pa_tb_job_cg         cp_presum      PRESUM = 0 to 3, one bin each
pa_tb_job_cg         cp_bank        tap bank 0 and 1
pa_tb_job_cg         cp_excl        X = 0, 1 to 3, 4 to 15
pa_tb_job_cg         cp_passes      one pass, several passes
pa_tb_job_cg         mode_bank      cross of mode and tap bank
pa_tb_report_cg      cp_npeaks      NPEAKS = 0 to 4, one bin each
pa_tb_report_cg      flags          LAST, ABORTED, OVERRUN, ACC_SAT, DUMP_CLIP and NC_SAT
                                    seen set, one cover point each
pa_tb_error_cg       cp_code        each error code of section 8
pa_tb_collision_cg   cp_kind        submit and flush at the head start, abort at the last
                                    selection and the cycle after, pop at a report's
                                    entry with the FIFO empty and with a report held,
                                    IRQ_STATUS write at JOB_DONE
==================== ============== ====================================================

2.2 Collision sweeps
--------------------

A host cannot place a write in the cycle of an engine event from the bus alone,
so each rule is provoked by repeating a short scenario with the write moved by
one cycle at a time around the event. The testbench times its writes by cycle
and reads the events it aims at from the top's unit interfaces (the sequencer's
start command to the front end, the front end's selections, the cell rows and
the result FIFO write), as the cell monitor does. Every trial's outcome is
checked, the outcomes must change exactly once along the sweep, and the change
must lie at the cycle given in the following table. Where the specification
leaves the order free, any change inside the free window is accepted, and the
outcome of each trial must still be consistent (an accepted abort ends the job
with an aborted report, a refused one lets it end normally).

========================================= ===================== ==============================
Rule                                      Event                 Later outcome from offset
========================================= ===================== ==============================
Abort at the last selection or after it   strobe of the last    0 to 5 (refused, normal end),
                                          selection             either outcome from 0 to 4
Pop at a report's entry, FIFO empty       result FIFO write     1 (accepted, report popped)
Pop at a report's entry, report held      result FIFO write     every offset pops the old head
IRQ_STATUS write at JOB_DONE              result FIFO write     1 (bit cleared)
Submit at the head start                  start command         -1 or 0 (accepted)
Flush at the head start                   start command         -1 or 0 (started job runs)
========================================= ===================== ==============================

The start command may follow the queue's start by one cycle, so submit and
flush may change at offset -1 or 0, and must change at the same offset. The
error bit of IRQ_STATUS is not swept, because a single host cannot make a
refused access and a write of IRQ_STATUS in one cycle.

3 Corner cases
==============

The corner cases of the requirements and the tests that cover them are given in
the following table.

================================================== ===================== ================================================
Corner case                                        Test                  Cover points
================================================== ===================== ================================================
Hypothesis window wrapping past the code end       code_wrap             START_CHIP = L - 200, satellite at h = 700,
                                                                         a 4-chip secondary across the wrap
Doppler midway between bins                        doppler_edges         residual of 2.5 bins at P = 8
Doppler at the FFT edge with zero padding          doppler_edges         residual of 8 bins at P = 9
Blanking burst across a partial boundary           blanking              burst of 300 samples over the end of partial 0
Fully blanked interval                             blanking              interval 1 of 3 blanked, BLANKED above N_I
Secondary chip change inside an interval           tiered_code           25 x 4,092 tiered code, START_CHIP = 1,000
Secondary chip change inside a 4 ms interval       tiered_e1             25 x 4,092 at 1.023 Mcps, K = 2, direct BOC
                                                                         then side-band on one satellite, a chip change
                                                                         inside every interval of every hypothesis
Abort mid-pass with a job queued                   abort_queued          aborted report of pass 1, next job checked
Reset mid-pass with a job queued                   reset_mid_pass        access and strobe in the first cycle after it
Direct-BOC side peaks inside the exclusion zone    boc_direct            no reported peak within 3 of the main peak
Direct-BOC side peaks, full code                   boc_side_peaks        4,092 chips at 1.023 Mcps, side peaks at h ± 3
                                                                         found, none reported with X = 3
Reset at a dump, an FFT and the peak search        reset_each_build      a job running and one queued at each reset
Abort of a pass of an overrun job                  overrun_short         aborted report after two overrun reports
================================================== ===================== ================================================

The tiered case and the direct-BOC side peaks run at two sizes. The short
tests have intervals of 0.4 ms and run about ten times faster than the full
ones. tiered_code takes the 4,092-chip code at the BPSK(10) rate, and
boc_direct takes 1,364 chips at six samples a chip.

tiered_e1 takes the 25 x 4,092 tiered code at 1.023 Mcps with one 4 ms
primary period per interval (1,636,800 cycles). With START_CHIP = 2,400 the
code offset E_c is 14,402 in direct BOC (START_SAMPLE = 2) and 4,801 in
side-band mode (START_SAMPLE = 1). For every hypothesis ``E_c + h`` then lies
between 1 and ``N_I - 1``, so the next replica period, and with it the next
secondary chip, starts strictly inside every interval (section 3.9 of the
interface specification). For the satellite it starts about 1,623 chips into
the interval, inside the fifth partial. Five alternating secondary chips from
SEC_START make every one of these period starts a chip change, and the test
checks this for every hypothesis of every interval. The direct-BOC job (P = 12,
K = 2, pre-sum 2 and a 32-tap low-pass of 2.5 MHz) runs first. The side-band
job (P = 12, K = 2, pre-sum 8, a 16-tap low-pass of 1 MHz, lobes at
±1.023 MHz) follows on the same satellite, with SEC_START advanced by the
periods that have passed. The satellite has 45 dB-Hz, a Doppler of
-2,250 Hz against a carrier center of -2,500 Hz (1.3 bins) and the code
Doppler of L1, and both jobs must put their top peak within one hypothesis
and one bin of it. The minimal build refuses the direct-BOC job with ABSENT
and runs the side-band job alone.

boc_side_peaks searches a 4,092-chip code in direct BOC at 1.023 Mcps over
two 4 ms intervals (P = 10, X = 3), with no pre-sum and one tap, so that the
chip edges stay sharp. The satellite has 60 dB-Hz and is placed from the
job's first strobe, as STATUS.RUNNING shows it, so that the main peak falls
on a whole hypothesis. With the main peak between two hypotheses, the side
peaks would also fall between two. The test requires a local maximum three
hypotheses either side of the main peak and above ten times the mean cell, no
reported peak within three of the main peak, and both side peaks next after
the main peak when the peak rule of section 3.13 is applied to the same cells
with X = 1. The minimal build checks the ABSENT refusal only.

Both tests are in ``dv/tests.mk``, so ``make test`` runs them with the other
top-level tests, on seeds 1 and 2 in the default build and seed 3 in the
minimal build. Their run times are given in the following table. Each run
was made alone by its ``make test`` rule (for example ``make
build/test/top.tiered_e1.1.default/status``), three at a time on a shared
8-core machine, twice, and the table gives the range. A 4 ms interval is
1,636,800 cycles, and the simulator ran 200,000 to 400,000 cycles a second.
With them, ``make -j3 test`` ran its 126 runs in 145 s.

================ ======= ===================== ===========
Test             Build   Intervals of 4 ms     Run time
================ ======= ===================== ===========
tiered_e1        default 4 (6.5 M cycles)      19 to 32 s
tiered_e1        minimal 2 (3.3 M cycles)      8 to 16 s
boc_side_peaks   default 2 (3.3 M cycles)      9 to 15 s
boc_side_peaks   minimal none, refusal only    below 1 s
================ ======= ===================== ===========

4 Running the tests
===================

A test is run from the repository root by the simulator with the file list
``dv/tb/tb.f`` and the top ``tb_top``, the test name in ``+TEST`` and an
optional seed in ``+SEED`` (otherwise the simulator's seed is used). The build
parameters PORT1_EN, BOC_DIRECT_EN and BLANKING_EN select the default or the
minimal build. ``make test`` runs the tests that ``dv/tests.mk`` lists.

Every partial must last at least 17,000 cycles to avoid an overrun, so an
interval at P = 8 takes at least 136,000 cycles. Most tests therefore use a
4,092-chip code at the BPSK(10) rate (8,184 samples per interval) and K of 1 to
3.

4.1 Gate-level runs
-------------------

The netlist that synthesis writes for each build runs the testbench
``dv/gl/tb_gl.sv`` (file list ``dv/gl/tb_gl.f``, top ``tb_gl``) in the
simulator, with the ASAP7 cell models of the layout flow's platform and the
macro models of ``rtl/macros/``, in four states and with the cells' timing
left out. It uses the host, plant, reference model and scoreboard of the
top-level testbench, but only the ports of ``pa_top``, so no checker is bound
and only the reports are compared with the model, not the cells. The netlist
has no parameters. The build parameters tell the testbench which build it
runs, and the ID register must agree.

Every flop and macro word starts unknown, with no random start. irq must read
unknown before the first clock edge, which shows that the start is unknown.
The reset is held for 8 cycles, and pready must be low from the second reset
cycle on. From the first cycle with rst_n high to the end of the test, pready,
pslverr and irq must be known at every edge, and every read must return known
prdata and pslverr. The first read is of ID, with its setup phase in the first
cycle after reset.

The gate-level runs are given in the following table. Each make target
synthesizes both builds first, so that the netlist is always that of the
current RTL. The times are the wall-clock times of the simulator alone, as the
targets print them, over three runs on a shared machine. The whole of ``make
gl`` (both targets), with synthesis at THREADS=3, took 100 s to 133 s.
Continuous integration does not run these targets, because it does not
synthesize.

========= ============ ========================================================== ======= ======= =======
Test      Target       Stimulus and checks                                        Cycles  Default Minimal
========= ============ ========================================================== ======= ======= =======
x_start   gl-reset     reset from unknown values, ID in the first cycle, STATUS,  1,023   1-2 s   1-2 s
                       IRQ_STATUS, ERROR and RESULT0 zero, irq low after 1,000
                       idle cycles
short_job gl-test      one pass of K = 2 at P = 8 on a random 3,600-chip code at  306,395 40-49 s 35-41 s
                       the BPSK(10) rate, satellites at 50 and 45 dB-Hz, the
                       report equal to the model (flags, NPEAKS, peaks, NOISE,
                       START, BLANKED), the top peak within one hypothesis and
                       one bin, JOB_DONE and irq, STATUS idle after the job
========= ============ ========================================================== ======= ======= =======

4.2 Unit tests of rare events
-----------------------------

Three events of the design are too rare or too long for the top-level tests,
and unit testbenches reach them instead. Each unit testbench takes its expected
values from its own model, and ``make test`` runs them with the rest of the
test list. They are given in the following table.

======================== ========================= ============================================================
Event                    Test                      Stimulus and checks
======================== ========================= ============================================================
Abort during the build   ``seq:abort_build``       16 random jobs. At the window swap of a pass that is not the
of a secondary index                               last, half the jobs get an abort 3 to 10 cycles later, while
                                                   the sequencer reduces the secondary index of the next pass's
                                                   window. The end token and the aborted record are checked as
                                                   in the other seq tests. After an accepted abort, every window
                                                   request must be the queue head's first window, and at least
                                                   one abort must land 3 to 11 cycles after a swap.
Carry into the upper     ``index_counter:random``  Counters of 12 bits (6 low) and 9 bits (4 low) with strobes
half of the input index                            from every cycle to one in eight and random resets, compared
                                                   with a plain counter in every cycle, and both must wrap.
Resampler phase exactly  ``frontend:exact_rates``  Front-end jobs whose rate words (0x4000_0000, 0x2000_0000,
on its carry edge                                  0x1000_0000 and 0x4100_0000) bring the phase of the
                                                   resampler's NCO exactly to its carry edge, every selection
                                                   compared with the testbench's own NCO.
======================== ========================= ============================================================

The 48-bit index of the front end first carries into its upper half after
2^24 strobes, which no simulation reaches. Its equality with a plain counter
is proved at the full width (``doc/coverage.rst``, section 4).

5 Readings of the specification
===============================

The testbench takes the following readings where the specification leaves a
choice.

* ACC_SAT, DUMP_CLIP and NC_SAT are set when a clamp changes a value. A sum
  that reaches a limit exactly sets no flag.
* Blanking settings apply in the model from the next strobe after the write.
  Tests change them only on quiet samples, because the specification allows
  four strobes.
* An aborted report's START is checked to lie within one selection spacing of
  the abort, not at an exact index, and at most one index before the strobe
  that precedes the abort, since a selection is scheduled up to four cycles
  after its strobe.
* The cycle of a selection is the cycle of the strobe that completes its
  group, since no other cycle of it is visible at the ports.
* A satellite lies at the hypothesis whose replica sample holds its code
  phase at resampled sample 0, that is the whole part of the position that
  the plant's geometry gives (section 1.3). A band-limited correlation peak is
  centered half a hypothesis below that position, so a position just above a
  whole number leaves two hypotheses almost equal. tiered_e1 and
  boc_side_peaks check their peaks against the whole part, and the other
  tests against the position itself.
* A job starts at most 1,200 cycles after the latest of its submit, the
  strobe of the previous job's last selection or end token, and the pop that
  frees a result entry for its first pass. A window load takes at most 1,200
  cycles, as section 6.1 of the specification gives.
* The window of a later pass is loaded while the pass before it runs.

6 Not yet covered
=================

The detection and implementation-loss targets are measured over 40 seeded
trials by their own make target (``make targets``), which continuous
integration runs beside the test list. The following items have no test: the
port-level cycle of a job's start (the collision sweeps time it from the start
command, which may lag it by one cycle), and a refused access in the same cycle
as a write of IRQ_STATUS.ERROR, which one host cannot make. Bits that no
register table names are not checked after a write, because smoke_regs compares
the staging registers through their field masks. The latest start of a job that
follows a job whose report was popped unread (the pop sweeps of ``collisions``)
is not checked, because that job's last selection is unknown, and a later pass
that waits for its window alone, with an entry free, is checked only for
starting at an interval boundary. Every run of the test list starts the design
from random register and memory values drawn from its seed.
