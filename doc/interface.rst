======================================
Pasilla-ACQ interface specification
======================================

1 Design
========

Pasilla-ACQ is a parallel code-phase and Doppler acquisition engine. One pass
searches 1,024 code-phase hypotheses by 16 Doppler bins (16,384 cells) on the
samples of one of two ADC ports. The samples are blanked, wiped of carrier,
pre-summed, filtered and resampled to 2 or 6 samples per chip. A folded matched
filter correlates every resampled sample against a 1,024-sample window of the
local replica and dumps P partial sums per coherent interval. A 16-point FFT
across the partials, zero-padded when P is below 16, gives the Doppler bins,
whose squared magnitudes are accumulated over K intervals. Each pass ends in a
report with the four largest peaks, the sum of all cells and the blanked-sample
count, read by the host from an 8-entry result FIFO.

The host programs the block over APB4. It loads the primary codes into two code
buffers, the FIR taps into two banks per port, and submits jobs into a 4-entry
queue. A job sweeps a grid of code steps (1,024 hypotheses each) inside Doppler
steps, one pass per grid point.

Everything in this document is visible at the top-level ports. The arithmetic
is given exactly, so that a model can reproduce every cell bit for bit.

1.1 Notation
------------

``round_shift(x, s)`` is ``x`` for ``s = 0`` and ``floor((x + 2^(s-1)) / 2^s)``
for ``s > 0``, in unbounded integers. ``sat(x, lo, hi)`` clamps ``x`` to
``[lo, hi]``. Words of the NCOs are unsigned modulo 2^32. A replica bit ``b``
stands for +1 when ``b = 0`` and for -1 when ``b = 1``.

2 Ports, clock and reset
========================

The block has one clock and one synchronous reset. The ports are listed in the
following table.

============== ===== ====== =======================================================
Port           Dir   Width  Description
============== ===== ====== =======================================================
clk            in    1      Clock, 409.2 MHz
rst_n          in    1      Synchronous reset, active low
adc0_valid     in    1      Port 0 sample strobe, at most one every fifth cycle
adc0_i         in    4      Port 0 in-phase sample, two's complement
adc0_q         in    4      Port 0 quadrature sample, two's complement
adc1_valid     in    1      Port 1 sample strobe (ignored in the minimal build)
adc1_i         in    4      Port 1 in-phase sample
adc1_q         in    4      Port 1 quadrature sample
psel           in    1      APB4 select
penable        in    1      APB4 enable
pwrite         in    1      APB4 write
paddr          in    16     APB4 byte address
pwdata         in    32     APB4 write data
pstrb          in    4      APB4 write strobes
pprot          in    3      APB4 protection (ignored)
pready         out   1      APB4 ready
prdata         out   32     APB4 read data
pslverr        out   1      APB4 error
irq            out   1      Level interrupt, active high
============== ===== ====== =======================================================

All inputs are sampled and all outputs are driven on the rising edge of clk.
ADC samples arrive at 81.84 Msps, a valid strobe every fifth cycle. A strobe
less than five cycles after the previous one on the same port is outside the
specification.

While rst_n is low, every control register, queue, FIFO and counter returns to
its reset value, adc0_valid and adc1_valid are ignored, pready is low and no
APB transfer completes. The first cycle with rst_n high is a normal cycle: an
ADC strobe in it is counted, and an APB setup phase in it is served. RAM
contents are not reset and are never read before the block has written them.
The block has one clock domain, so this reset is the only one.

3 Sample path
=============

Each port has its own front end, which runs on every strobe of its port whether
or not a job uses the port. A job takes the resampled samples of its own port.

3.1 Input index
---------------

Each port counts its strobes from reset in a 48-bit input index ``k``. The
first strobe after reset has index 0.

3.2 Pulse blanking
------------------

Blanking is enabled per port by BLANK_CFG.ENABLE. A sample triggers when
``|I| + |Q| >= THRESHOLD`` (``|-8|`` is 8). A triggering sample and the HOLD
samples that follow it are blanked, and a trigger during the hold restarts it.
A hold runs for the HOLD in force at its trigger. A blanked sample enters the
wipe-off as I = Q = 0. Clearing ENABLE also ends a hold in progress.
BLANK_COUNT counts blanked samples from reset and wraps at 2^32. Settings
written while samples flow take effect within four strobes. In the minimal
build blanking is absent, and BLANK_CFG and BLANK_COUNT read as zero.

3.3 Carrier wipe-off
--------------------

A job's first input sample is ``j = 0``. The carrier phase starts at
``theta_0 = 0`` and steps by the carrier word in force, ``theta_(j+1) =
theta_j + F_j``. Sample ``j`` is wiped with ``a = theta_j[31:26]``:

* ``c = round(127 cos(2 pi (a + 0.5) / 64))``,
  ``s = round(127 sin(2 pi (a + 0.5) / 64))``
* ``wI = round_shift(I c + Q s, 4)``, ``wQ = round_shift(Q c - I s, 4)``

The wiped values lie in [-127, 127]. A positive carrier word moves a signal at
``+F * 81.84 MHz / 2^32`` to zero frequency.

3.4 Pre-sum
-----------

The wiped samples of a job are summed in groups of ``2^PRESUM`` consecutive
samples, group ``m`` holding samples ``j = m 2^PRESUM`` to
``m 2^PRESUM + 2^PRESUM - 1``. The sum ``x_m`` is the pre-summed sample.

3.5 Resampler
-------------

The resampler phase starts at ``psi_0 = 0x8000_0000`` and steps by the code
word in force once per pre-summed sample. Pre-summed sample ``m`` is selected
when ``psi_m + W_m`` carries out of 32 bits, and ``psi_(m+1) = (psi_m + W_m) mod
2^32``. The index of a selection is the input index ``k`` of the last sample of
its group. The selections of a job, counted from 0, are its resampled samples
``n``.

3.6 FIR filter and output
-------------------------

Each port has two tap banks of 32 signed 8-bit taps, and a bank uses its first
``T = NTAPS + 1`` taps. For selection ``n`` of pre-summed sample ``m`` the
filter forms ``y = sum over t = 0 .. T-1 of tap_t x_(m-t)``, where ``x`` before
the job's first group is zero. The resampled sample is
``sat(round_shift(y, OUT_SHIFT), -8, 7)`` for I and Q alike.

3.7 Schedule
------------

A job's samples are cut into intervals, partials and passes by ``n`` alone. The
terms are given in the following table.

============== ===============================================================
Term           Definition
============== ===============================================================
spc            6 in direct-BOC mode, 2 otherwise
L              CODE_LEN, in chips
N_I            interval length, ``(PERIODS + 1) L spc`` samples
Interval       samples ``n = g N_I`` to ``(g + 1) N_I - 1`` form interval g
Partial        an accumulator, zero at every interval start, adds P for each
               sample, and the sample that brings it to N_I or above ends a
               partial, after which N_I is subtracted
Pass           K consecutive intervals
============== ===============================================================

A partial therefore holds ``floor(N_I / P)`` or ``ceil(N_I / P)`` samples, and
the last sample of every interval ends its last partial.

A job runs passes ``p = 0 .. NP - 1`` with ``NP = (CODE_STEPS + 1)
(DOPP_STEPS + 1)``. Pass ``p`` uses Doppler step ``d = floor(p / Nc)`` and code
step ``c = p mod Nc``, with ``Nc = CODE_STEPS + 1``. Pass 0 starts at ``n = 0``.
Each later pass starts at the end of the pass before it, unless it must wait
(section 6.4), and then at a later interval boundary. Samples outside every pass
are not used.

3.8 Carrier and code words
--------------------------

The words of Doppler step ``d`` are ``F_d = CARR_START + d CARR_STEP`` and
``W_d = RATE + CDOPP_START + d CDOPP_STEP``, modulo 2^32. In side-band mode
interval ``i`` of a pass (counted from 0 in the pass) uses the carrier word
``F_d + LOBE`` when ``i`` is even (upper lobe) and ``F_d - LOBE`` when ``i`` is
odd (lower lobe). In every other mode the carrier word is ``F_d``.

At a job's start the words of its pass 0, interval 0 are in force. After the
selection that ends an interval, the words of the next interval apply, either
interval ``i + 1`` of the same pass or interval 0 of the next pass. A carrier
word applies to the phase step taken after the first input sample that follows
that selection, and a code word to the step taken after the first pre-summed
sample that follows it. While a pass waits, the words of its interval 0 stay in
force.

3.9 Replica and hypotheses
--------------------------

Replica sample ``r`` has chip ``ch = floor(r / spc) mod L``, period ``q =
floor(r / (spc L))`` and secondary chip ``s = (SEC_START + q) mod (SEC_LEN + 1)``.
Its bit is ``code[ch] xor sec_code[s]``, and in direct-BOC mode also xor
``((r mod 6) >= 3)``, the sine-phased subcarrier.

Code step ``c`` has the code offset ``E_c = (E_0 + 1024 c) mod (L spc)`` with
``E_0 = START_CHIP spc + START_SAMPLE``. Hypothesis ``h`` (0 to 1023) of a pass
correlates resampled sample ``n`` with replica sample ``r = n + E_c + h``.
A window that runs past the code end continues in the next period with the next
secondary chip.

3.10 Matched filter and dump
----------------------------

For every hypothesis the filter keeps signed 16-bit sums of I and Q. Each
sample adds ``+I`` and ``+Q`` where the replica bit is 0 and ``-I`` and ``-Q``
where it is 1, and the result saturates to [-32767, 32767]. A saturation sets
ACC_SAT in the pass's report. Every partial starts from zero.

At the end of partial ``p`` the sums are dumped as
``sat(round_shift(sum, DUMP_SHIFT), -127, 127)``. A dump that clips sets
DUMP_CLIP in the pass's report.

3.11 FFT
--------

For each hypothesis the partial dumps ``x_0 .. x_(P-1)`` of an interval, with
``x_p = 0`` for ``P <= p <= 15``, enter a 16-point FFT. It is a radix-2² FFT
whose only rounding is at the twiddle multiply. Write ``n = 8 n1 + 4 n2 + n3``
with ``n3`` from 0 to 3. The stages are as follows.

#. ``u(n2, n3) = x[4 n2 + n3] + x[4 n2 + n3 + 8]`` and
   ``v(n2, n3) = x[4 n2 + n3] - x[4 n2 + n3 + 8]``.
#. ``y(0, 0, n3) = u(0, n3) + u(1, n3)``, ``y(0, 1, n3) = u(0, n3) - u(1, n3)``,
   ``y(1, 0, n3) = v(0, n3) - j v(1, n3)``, ``y(1, 1, n3) = v(0, n3) + j v(1, n3)``.
#. ``z(k1, k2, n3) = R(y(k1, k2, n3), n3 (k1 + 2 k2))`` with the twiddle
   rounding ``R``.
#. ``X[k1 + 2 k2 + 4 k3]`` is the exact 4-point DFT of ``z(k1, k2, n3)`` over
   ``n3``, ``sum over n3 of z(k1, k2, n3) exp(-j 2 pi n3 k3 / 4)``.

For ``y = a + j b`` and twiddle index ``t``, ``R(y, t) = re + j im`` with
``re = floor((a C_t + b S_t + 2048) / 4096)`` and
``im = floor((b C_t - a S_t + 2048) / 4096)``. The constants are given in the
following table.

==== ======== ========
t    C_t      S_t
==== ======== ========
0    4096     0
1    3784     1567
2    2896     2896
3    1567     3784
4    0        4096
6    -2896    2896
9    -3784    -1567
==== ======== ========

``C_t = round(4096 cos(2 pi t / 16))`` and ``S_t = round(4096 sin(2 pi t /
16))``. The outputs fit in 13 bits.

Bin ``b`` holds the residual frequency ``b / (16 T_p)`` for ``b < 8`` and
``(b - 16) / (16 T_p)`` for ``b >= 8``, where ``T_p`` is the mean partial
duration ``N_I / (P f_s)`` and ``f_s`` the resampled rate. Bin 8 holds both
edges of the band.

3.12 Non-coherent accumulation
------------------------------

Each FFT output gives ``m = min(65535, round_shift(re² + im², MAG_SHIFT))``.
The first interval of a pass writes ``m`` into its cell, and each later
interval adds it with saturation at 65535. Either clamp sets NC_SAT in the
pass's report. In side-band mode both lobes add into the same cells.

3.13 Peaks
----------

After the last interval of a pass, hypothesis ``h`` has the value ``v_h``, the
largest of its 16 cells, and the bin ``b_h``, the lowest bin holding it. With
the exclusion half-width ``X = EXCL``, ``h`` is a peak when every ``h'`` from
``h - X`` to ``h - 1`` has ``v_h' < v_h`` and every ``h'`` from ``h + 1`` to
``h + X`` has ``v_h' <= v_h``, counting only ``h'`` from 0 to 1023. Two peaks
are therefore always more than X apart. The report holds the four largest peaks
by value, ties going to the lower hypothesis, in descending order, and NPEAKS
says how many there are. Unused peak slots are zero. NOISE is the sum of all
16,384 cells.

A peak at hypothesis ``h`` and bin ``b`` puts the replica sample ``E_c + h`` on
resampled sample 0 of the job's time base, at the residual frequency of bin
``b``.

4 Registers
===========

The registers sit on APB4 with 32-bit data. The address map is given in the
following table, with byte addresses.

=============== ================ ==== ==================================================
Address         Name             Type Description
=============== ================ ==== ==================================================
0x0000          ID               RO   Identity and build
0x0004          CMD              WO   Submit, flush and pop commands
0x0008          ABORT            WO   Abort the running job
0x000C          STATUS           RO   Queue, result and sequencer state
0x0010          IRQ_ENABLE       RW   Interrupt enables
0x0014          IRQ_STATUS       RW1C Interrupt status
0x0018          ERROR            RO   Code of the last refused access
0x0040-0x006C   JOB_*            RW   Job staging registers (section 5)
0x0080-0x00A4   RESULT0-9        RO   Head report of the result FIFO (section 7)
0x0100-0x017F   PORT0_*          mix  Port 0 settings
0x0180-0x01FF   PORT1_*          mix  Port 1 settings
0x1000-0x14FF   CODE0            WO   Code buffer 0, 320 words
0x1800-0x1CFF   CODE1            WO   Code buffer 1, 320 words
=============== ================ ==== ==================================================

4.1 Bus behaviour
-----------------

Every register resets to zero except ID. Writes complete with no wait state and
reads with one (pready is low in the first access cycle). Address bits 1:0 are
ignored, and a write to a read-only register is ignored without an error.
pslverr is valid with pready and marks a refused access. A refused write
changes nothing, and a refused read returns zero. Read-write registers honour
pstrb byte by byte. A command in CMD or ABORT acts only when byte 0 is strobed.
A code buffer write must strobe all four bytes. Reading a write-only register
returns zero. Bits that no table names read as zero and ignore writes. An
address outside the map, including the gaps inside a port's block, is refused
with error code ADDRESS. A partial write to a code buffer that is in use is
refused with CODE_BUSY. Every refusal writes its code into ERROR and sets
IRQ_STATUS.ERROR.

4.2 Global registers
--------------------

The global register fields are given in the following table.

============ ======= ===================================================================
Register     Bits    Field
============ ======= ===================================================================
ID           31:16   0x5041
ID           15:12   Version major, 1 for release 1.0
ID           11:8    Version minor, 0 for release 1.0
ID           2       Blanking present
ID           1       Direct BOC present
ID           0       Port 1 present
CMD          0       SUBMIT: push the staged job into the queue
CMD          1       FLUSH: drop every queued job that has not started
CMD          2       POP: drop the head report of the result FIFO
ABORT        2:0     SEQ: sequence number of the job to abort
STATUS       2:0     QUEUED, jobs in the queue (0 to 4)
STATUS       7:4     RESULTS, reports in the result FIFO (0 to 8)
STATUS       8       RUNNING, a job has started and has not reached its end
STATUS       11:9    RUN_SEQ, sequence number of the running job, or of the last started
                     job when none runs (0 after reset)
STATUS       12      HELD, the running job waits for a result entry or a window
STATUS       13      RUN_PORT, port of the running job, or of the last started job when
                     none runs (0 after reset)
STATUS       19:16   RESERVED, result entries held or reserved (0 to 8)
STATUS       20      BUSY, the last started job still holds its buffer and bank
IRQ_ENABLE   2:0     Enables of RESULT, JOB_DONE and ERROR
IRQ_STATUS   0       RESULT, the result FIFO is not empty (read only)
IRQ_STATUS   1       JOB_DONE, a report flagged LAST entered the FIFO (write 1 to clear)
IRQ_STATUS   2       ERROR, an access was refused (write 1 to clear)
ERROR        3:0     Error code of the last refused access (section 8)
============ ======= ===================================================================

The interrupt is ``irq = |(IRQ_STATUS & IRQ_ENABLE)``. When CMD carries several
commands they act in the order POP, FLUSH, SUBMIT. A refused one does not stop
the others, the write returns pslverr, and ERROR keeps the last refusal in that
order.

4.3 Port registers
------------------

Port ``q`` sits at ``0x0100 + 0x80 q``. Its registers are given in the
following table.

======== ============= ==== ======= ===================================================
Offset   Name          Type Bits    Field
======== ============= ==== ======= ===================================================
0x00     BLANK_CFG     RW   4:0     THRESHOLD, 0 to 31
0x00     BLANK_CFG     RW   15:8    HOLD, samples blanked after a trigger
0x00     BLANK_CFG     RW   31      ENABLE
0x04     BLANK_COUNT   RO   31:0    Blanked samples since reset
0x08     BANK0_NTAPS   RW   4:0     Taps of bank 0 minus one
0x0C     BANK1_NTAPS   RW   4:0     Taps of bank 1 minus one
0x40     BANK0_TAPS    RW   31:0    Eight words, tap ``4w + b`` in byte ``b`` of word ``w``
0x60     BANK1_TAPS    RW   31:0    Eight words, as bank 0
======== ============= ==== ======= ===================================================

A write to a bank's NTAPS or taps is refused with BANK_BUSY while a job that
names this port and bank is queued or is the last started job and still BUSY.
In the minimal build the port 1 registers read as zero and ignore writes.

4.4 Code buffers
----------------

Word ``w`` (0 to 319) of a code buffer holds chips ``32 w`` to ``32 w + 31``,
chip ``32 w + i`` in bit ``i``. A write is refused with CODE_BUSY while a
queued job, or the last started job while BUSY, names the buffer. The buffers
cannot be read back.

5 Job staging registers
=======================

The host writes a job into the staging registers and pushes it with
CMD.SUBMIT. The staging registers keep their values after a submit. Their
fields are given in the following table.

======= =============== ===== ============ ================ ==============================================================
Address Register        Bits  Field        Range            Meaning
======= =============== ===== ============ ================ ==============================================================
0x40    JOB_MODE        7:0   TAG          any              Host tag, returned in reports
0x40    JOB_MODE        8     PORT         0, 1             ADC port
0x40    JOB_MODE        10:9  MODE         0 to 3           0 BPSK(10), 1 BPSK(1), 2 direct BOC(1,1), 3 side-band BOC(1,1)
0x40    JOB_MODE        11    CODE_BUF     0, 1             Code buffer
0x40    JOB_MODE        13:12 PERIODS      0 to 3           Primary periods per interval minus one, 0 in BPSK(10)
0x40    JOB_MODE        18:14 NPART        8 to 16          Partials per interval, P
0x40    JOB_MODE        24:19 K            0 to 63          Intervals per pass minus one
0x40    JOB_MODE        25    TAP_BANK     0, 1             FIR tap bank of the port
0x40    JOB_MODE        27:26 PRESUM       0 to 3           Pre-sum of 2^PRESUM samples
0x44    JOB_SHIFT       4:0   OUT_SHIFT    0 to 23          FIR output shift
0x44    JOB_SHIFT       11:8  DUMP_SHIFT   0 to 15          Partial dump shift
0x44    JOB_SHIFT       15:12 MAG_SHIFT    0 to 15          Magnitude shift
0x44    JOB_SHIFT       19:16 EXCL         0 to 15          Exclusion half-width X
0x48    JOB_CODE        13:0  CODE_LEN     16 to 10230      Primary code length L
0x48    JOB_CODE        29:16 START_CHIP   below L          Code offset of step 0, chips
0x4C    JOB_STEPS       2:0   START_SAMPLE below spc        Code offset of step 0, samples
0x4C    JOB_STEPS       15:8  CODE_STEPS   0 to 255         Code steps minus one
0x4C    JOB_STEPS       23:16 DOPP_STEPS   0 to 255         Doppler steps minus one
0x50    JOB_SEC_CODE    31:0  SEC_CODE     any              Secondary code, chip s in bit s
0x54    JOB_SEC         4:0   SEC_LEN      0 to 31          Secondary length minus one
0x54    JOB_SEC         12:8  SEC_START    0 to SEC_LEN     Secondary chip of replica period 0
0x58    JOB_CARR_START  31:0  CARR_START   any              Carrier word of Doppler step 0
0x5C    JOB_CARR_STEP   31:0  CARR_STEP    any              Carrier word step
0x60    JOB_RATE        31:0  RATE         1 to 0x4100_0000 Code-rate word
0x64    JOB_CDOPP_START 31:0  CDOPP_START  ±2^20            Code Doppler word of step 0, signed, ends included
0x68    JOB_CDOPP_STEP  31:0  CDOPP_STEP   ±2^12            Code Doppler step, signed, ends included
0x6C    JOB_LOBE        31:0  LOBE         any              Side-band lobe offset
======= =============== ===== ============ ================ ==============================================================

A submit is refused with QUEUE_FULL when four jobs are queued, else with
ABSENT when the job names port 1 or direct BOC and the build lacks it, else
with RANGE when a field is outside its range.

RATE is ``spc f_chip 2^PRESUM 2^32 / 81.84e6`` for the chip rate ``f_chip``,
so a BPSK(10) code with no pre-sum takes 0x4000_0000 (20.46 Msps). A code
Doppler of ``f_c`` chips per second adds ``spc f_c 2^PRESUM 2^32 / 81.84e6``.
The rate limit keeps the resampled rate at or below one sample every 19.6
cycles, which the filter sustains. Every word ``W_d`` of a job must be at least
1, that is, ``RATE + CDOPP_START + d CDOPP_STEP`` must not reach zero or wrap
below it, and a job that breaks this is outside the specification.

6 Jobs
======

6.1 Queue and start
-------------------

Submitted jobs wait in a 4-entry queue and start in order. The job at the head
starts once all of the following hold.

* The previous job is no longer BUSY, that is, the filter has swept its last
  sample or its end token.
* A result entry can be reserved for its first pass (RESERVED below 8).
* The replica window of its first pass has been loaded, which takes about
  1,100 cycles and may overlap the previous job.

The head job starts at most 1,200 cycles after the latest of its submit, the
strobe of the previous job's last selection or end token, and the pop that
lets a result entry be reserved for its first pass.

At the start the job gets its sequence number, one more (modulo 8) than the
job before. The first job after reset gets 0. The start applies from the strobe of
the job's port in the cycle of the start, or else from the first strobe after
it. That strobe becomes the job's input sample ``j = 0``: the
carrier and resampler phases are loaded, the pre-sum restarts and the FIR
history is cleared. The job's first selection is its first resampled sample,
and pass 0 starts there.

6.2 Passes and reports
----------------------

Every pass ends in one report, and reports leave in the order of their passes.
The last pass of a job has LAST set. A job that is aborted ends instead with an
aborted report with LAST and ABORTED set, after the reports of its earlier
passes. The report of a pass is in the result FIFO within 20,000 cycles of the
strobe of the pass's last selection. An aborted report is in the result FIFO
within 20,000 cycles of the strobe of its end token.

6.3 Result entries
------------------

A pass starts only when a result entry is reserved for it. RESERVED counts the
reports in the FIFO, the reports in flight and the entries reserved for passes
that have started, and POP frees one. No report is ever dropped.

6.4 Waiting pass
----------------

The window of a job's next pass is loaded while the pass before it runs. At the
selection that ends a pass, the next pass of the job starts with the following
selection if an entry can be reserved and its window has been loaded. Otherwise
the pass waits (STATUS.HELD) and the job's selections go on unused. An entry
that is free at that selection, or that becomes free later, is reserved, and a
window load is started for the next interval boundary. The pass starts at the
first targeted boundary at which that window is ready. After each missed target
the next target lies 2, 4, and so on up to 64 intervals ahead, so that
intervals shorter than a window load, which takes at most 1,200 cycles, cannot
hold the pass forever. The waiting pass keeps its code offset and Doppler step,
and its replica follows ``r = n + E_c + h`` at its real ``n``, so the secondary
chip advances with the skipped periods. The report's START gives the pass's
first selection.

6.5 Abort
---------

A write of ABORT.SEQ is accepted when a job is RUNNING with that sequence
number, and is otherwise refused with ABORT_SEQ. After an accepted abort the
next selection of the job's port to be scheduled is the end token. A selection
is scheduled up to four cycles after the strobe of the last input sample of
its group, so the end token can be a selection whose strobe came just before
the write. It carries no
sample, and it ends the job with an aborted report. A waiting job without a
reserved entry sends its end token at the first selection after an entry is
reserved. The aborted report gives the number of the pass that was running or
waiting, START is the index of the end token and BLANKED is zero. Queued jobs
are not affected and start as usual.

6.6 Flush
---------

FLUSH drops every job in the queue that has not started, without reports. A
job that starts in the same cycle as a flush is not dropped.

7 Report
========

RESULT0 to RESULT9 at 0x0080 to 0x00A4 show the report at the head of the
result FIFO, and read as zero when it is empty. CMD.POP drops it. The report
words are given in the following table.

========= ======= =========== ========================================================
Word      Bits    Field       Meaning
========= ======= =========== ========================================================
RESULT0   7:0     TAG         Host tag of the job
RESULT0   10:8    SEQ         Sequence number of the job
RESULT0   11      PORT        Port of the job
RESULT0   12      LAST        Last report of the job
RESULT0   13      ABORTED     The job was aborted
RESULT0   14      OVERRUN     A dump met an unread coherent interval (section 9)
RESULT0   15      ACC_SAT     A filter sum saturated
RESULT0   16      DUMP_CLIP   A partial dump clipped
RESULT0   17      NC_SAT      A cell or magnitude saturated
RESULT0   20:18   NPEAKS      Number of valid peaks, 0 to 4
RESULT1   15:0    PASS        Pass number within the job
RESULT2   31:0    START_LO    Input index of the pass's first selection, bits 31:0
RESULT3   15:0    START_HI    Bits 47:32 of the same index
RESULT4-7 15:0    VALUE       Peak value, peaks 0 to 3 in descending order
RESULT4-7 25:16   HYP         Peak hypothesis
RESULT4-7 29:26   BIN         Peak bin
RESULT8   31:0    NOISE       Sum of all cells of the pass
RESULT9   31:0    BLANKED     Blanked samples of the port with input index above START,
                              up to and including the pass's last selection
========= ======= =========== ========================================================

An aborted or overrun report has no peaks and a zero NOISE. The saturation
flags of an aborted or overrun report, and OVERRUN of an aborted one, are free.

8 Errors and collisions
=======================

A refused access returns pslverr and leaves ERROR with one of the codes given in
the following table.

==== ============ ==========================================================
Code Name         Cause
==== ============ ==========================================================
1    QUEUE_FULL   SUBMIT with four jobs queued
2    RANGE        SUBMIT with a field out of range, or a partial code write
3    ABSENT       SUBMIT naming port 1 or direct BOC in a build without it
4    CODE_BUSY    Code buffer write while a queued or BUSY job names it
5    BANK_BUSY    Tap or NTAPS write while a queued or BUSY job names the bank
6    POP_EMPTY    POP with the result FIFO empty
7    ABORT_SEQ    ABORT of a job that is not running
8    ADDRESS      Access outside the map
==== ============ ==========================================================

Where two requests meet on one resource, the outcome is as follows.

* A code buffer or tap bank is written only while no job uses it, so a host
  write never meets the engine's read.
* A submit in the cycle in which the head job starts sees the queue after the
  start.
* A flush in the cycle in which the head job starts drops the rest of the
  queue, and the started job runs.
* An abort whose access cycle lies within four cycles of the strobe of the
  job's last selection may meet that selection as it is scheduled, and the
  order is free. Either the abort is accepted and that selection becomes the
  end token, so that the job ends with an aborted report, or the abort is
  refused with ABORT_SEQ and the job ends normally. pslverr tells the host
  which.
* An abort of a waiting job is accepted, and its end token waits for an entry.
* A report enters the FIFO in the first cycle in which STATUS.RESULTS and
  IRQ_STATUS.RESULT count it. A pop in that cycle pops the old head, and is
  refused if the FIFO was empty, because the new report could not yet be read.
* A write of IRQ_STATUS in the cycle in which the same bit is set leaves it
  set.

9 Rates and limits
==================

The block keeps up with the rates given in the following table.

====================================== ==========================================
Item                                   Figure
====================================== ==========================================
Resampled rate                         at most one sample every 19.6 cycles
FIR                                    32 taps in 16 cycles per output
Filter                                 16 cycles per sample, 1 more per interval
FFT                                    about 16,400 cycles per interval, whatever P
Report                                 within 20,000 cycles of the last selection
Window load                            about 1,100 cycles, at most 1,200
====================================== ==========================================

An interval's FFT reads its coherent RAM for about 16,400 cycles after its last
dump, one read a cycle for the 16,384 points and a few cycles of alignment.
A dump that arrives while an earlier interval is still being read is dropped.
From then on the pass is overrun. Its later intervals are not read, its report
has OVERRUN set, no peaks and a zero NOISE, and it still leaves in order. No
overrun occurs while every partial lasts at least 17,000 cycles, which holds
for every interval of 1 ms or more at P up to 16.

10 Builds
=========

The default build has both ports, direct-BOC mode and blanking. The minimal
build leaves out the second front end, the direct-BOC replica and blanking at
build time. Side-band BOC stays. The ID register tells the builds apart.
