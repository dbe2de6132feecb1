======================================
Pasilla-TRK interface specification
======================================

1 Design
========

Pasilla-TRK is a tracking correlator engine of 48 channels. Each channel
tracks one signal on one of two ADC ports: GPS L1 C/A, Galileo E1 B/C, GPS L5
I/Q, Galileo E5a I/Q, or any signal built the same way. A channel wipes the
carrier off its port's samples and correlates them against a data replica and
a pilot replica at early, prompt and late taps. At the end of every interval
it scales the six sums, rotates the data sums onto the pilot, combines the two
components coherently and writes one record into a FIFO that the host reads.
The tracking loops run in host software, which reads the records and commits
new NCO words.

Samples of both ports are collected in blocks of 256 sample pairs. Twelve
lanes each serve four fixed channels, one sample a cycle, while the next block
fills. A channel's state lives in memories between blocks. Every command is
stamped with the block that is filling when it is accepted and takes effect
from the next block, so the records depend only on the port samples, the
commands and the sample counter at each command's acceptance.

Everything in this document is visible at the top-level ports. The arithmetic
is given exactly, so that a model can reproduce every record bit for bit.

1.1 Notation
------------

``round_shift(x, s)`` is ``x`` for ``s = 0`` and ``floor((x + 2^(s-1)) / 2^s)``
for ``s > 0``, in unbounded integers. ``sat(x, lo, hi)`` clamps ``x`` to
``[lo, hi]``. Words are unsigned modulo 2^32 unless they are called signed. A
replica bit ``b`` stands for +1 when ``b = 0`` and for -1 when ``b = 1``.
``x[h:l]`` are bits ``h`` down to ``l`` of ``x``.

2 Ports, clock and reset
========================

The block has one clock and one synchronous reset. The ports are listed in
the following table.

============== ===== ====== =======================================================
Port           Dir   Width  Description
============== ===== ====== =======================================================
clk            in    1      Clock, 409.2 MHz
rst_n          in    1      Synchronous reset, active low
adc_valid      in    1      Sample strobe of both ports
adc0_i         in    4      Port 0 in-phase sample, two's complement
adc0_q         in    4      Port 0 quadrature sample, two's complement
adc1_i         in    4      Port 1 in-phase sample, two's complement
adc1_q         in    4      Port 1 quadrature sample, two's complement
psel           in    1      APB4 select
penable        in    1      APB4 enable
pwrite         in    1      APB4 write
paddr          in    16     APB4 byte address
pwdata         in    32     APB4 write data
pstrb          in    4      APB4 write strobes (ignored)
pprot          in    3      APB4 protection (ignored)
pready         out   1      APB4 ready
prdata         out   32     APB4 read data
pslverr        out   1      APB4 error
irq            out   1      Level interrupt, active high
============== ===== ====== =======================================================

All inputs are sampled and all outputs are driven on the rising edge of clk.
Both ports are sampled by one ADC clock at 81.84 Msps, so one strobe every
fifth cycle carries a sample of each port.

While rst_n is low, every control register, counter, channel state and the
record FIFO return to their reset values, adc_valid is ignored, pready is low
and no APB transfer completes. The first cycle with rst_n high is a normal
cycle: a strobe in it is accepted, and an APB setup phase in it is served.
After reset every channel is IDLE and every configuration word reads as zero.
The code RAM is not cleared, and a code word that has not been written since
power-up reads as an undefined value. The block has one clock domain, so this
reset is the only one.

3 Sample input and schedule
===========================

3.1 Sample counter and rate check
---------------------------------

A strobe is accepted when no strobe was accepted in the four cycles before
it. A strobe less than five cycles after the last accepted one is ignored and
its samples are dropped. IRQ_STATUS.RATE is raised in the cycle after the
ignored strobe. The first strobe after reset is always accepted.

Accepted strobes are numbered from 0, the first after reset, modulo 2^32. The
number of a strobe is the sample index ``n`` of both its samples. The sample
counter ``SC`` in a cycle is the number of strobes accepted in earlier cycles
(modulo 2^32). A read of SAMPLE_COUNT returns ``SC`` of the cycle in which
the read completes. Block ``b`` holds samples ``256 b``
to ``256 b + 255``. The filling block in a cycle is ``SC[31:8]``, the block
that the next accepted strobe belongs to.

3.2 Stamps
----------

A command (START, STOP or COMMIT) is accepted in the cycle in which its APB
write completes without error. Its stamp ``k`` is the filling block in that
cycle. A strobe accepted in the same cycle is counted after the command, so a
command in the cycle of a block's last strobe is stamped with that block. A
command stamped ``k`` takes effect for the samples of block ``k + 1`` and
later, as sections 5.2 to 5.4 give.

3.3 Processing schedule
-----------------------

This section explains the timing of records and states. It is not needed to
compute record contents.

A block is processed once it is full. Processing starts 4 cycles after the
cycle of the block's last strobe and lasts 1,280 cycles: four slots of 256
processing cycles, each followed by a 64-cycle gap. Lane ``l`` serves channels
``4 l`` to ``4 l + 3`` and processes channel ``4 l + s`` in slot ``s``,
sample ``256 b + t`` in processing cycle ``t``. A record is written into the
FIFO at most 70 cycles after the last processing cycle of the slot in which
its interval ends.
With strobes at the nominal rate and an empty FIFO, a record is at the head
at most 3,000 cycles after the strobe of its interval's last sample.

4 Channel model
===============

4.1 Start and phases
--------------------

A running channel has a code NCO, a carrier NCO and two components, data
(component 0) and pilot (component 1), each enabled by DATA_EN and PILOT_EN.
Its configuration (section 7.8) gives the start sample ``S``, the code length
``L``, the start code fraction, the start carrier fraction and the start words.

The channel processes the samples of its port (PORT) from ``S`` on. Write
``m = n - S`` for the samples of the channel, modulo 2^32, counted from 0 at
``S``. The state at sample ``m`` is:

* the code phase ``P_m``, an unbounded integer in units of 2^-32 chip, with
  ``P_0 = CODE_FRAC``;
* the carrier phase ``Theta_m``, an unbounded integer in units of 2^-32 cycle,
  with ``Theta_0 = CARR_FRAC``.

Each sample steps both: ``P_(m+1) = P_m + R_m`` and
``Theta_(m+1) = Theta_m + W_m``, where ``R_m`` is the code rate word in force
(unsigned, below 2^31) and ``W_m`` the carrier word in force as a signed
32-bit value. The chip count is ``K_m = floor(P_m / 2^32)``, so ``K_0 = 0``.
Since ``R_m < 2^31``, ``K`` grows by at most one chip a sample. The chip index
is ``K_m mod L`` and the epoch is ``floor(K_m / L)``. The epoch count is
``(START_EPOCH + floor(K_m / L)) mod 2^16``.

4.2 Carrier wipe-off
--------------------

Sample ``m`` has the port's samples ``I`` and ``Q`` (from -8 to 7). With
``a = Theta_m[31:27]`` (the top five bits of the carrier fraction), the wiped
values are

* ``c_a = round(15 cos(2 pi (a + 0.5) / 32))``,
  ``s_a = round(15 sin(2 pi (a + 0.5) / 32))``,
* ``wI = I c_a + Q s_a`` and ``wQ = Q c_a - I s_a``.

They lie in [-176, 176]. A positive carrier word moves a signal at
``+W * 81.84 MHz / 2^32`` to zero frequency. The table is given in the
following table for ``a`` from 0 to 7. The other entries follow from
``c_(a+8) = -s_a`` and ``s_(a+8) = c_a``.

==== ==== ====
a    c_a  s_a
==== ==== ====
0    15   1
1    14   4
2    13   7
3    12   10
4    10   12
5    7    13
6    4    14
7    1    15
==== ==== ====

4.3 Replica
-----------

The replica of component ``c`` at code phase ``X`` (an integer in units of
2^-32 chip) has the chip count ``k = floor(X / 2^32)``, which may be negative,
and the fraction ``f = X mod 2^32``. Its bit is

``code_c(k mod L) xor sec_c(floor(k / L)) xor (BOC and f[31])``

where ``code_c(i)`` is chip ``i`` of the component's primary code
(section 4.5), ``sec_c(e)`` is the secondary chip of epoch ``e`` (section 4.6)
and the last term is the sine-phased BOC(1,1) subcarrier, present when BOC is
set. Epoch -1 is the epoch before ``S``. A generator code has no state before
``S``, so for a component whose code comes from the generator the term
``code_c(k mod L)`` reads as 0 at ``k = -1``. A memory code reads chip
``L - 1`` there.

The taps of component ``c`` with spacing ``D = SPACING_c`` (0 to 0x8000, in
units of 2^-16 chip) sit at the code phases

* early ``P_m + 2^16 D``, prompt ``P_m`` and late ``P_m - 2^16 D``.

Each tap therefore reads the previous, current or next chip of the prompt.

4.4 Accumulation and intervals
------------------------------

Each channel has six complex sums: data early, prompt and late, then pilot
early, prompt and late. For every sample of an interval, each sum of an
enabled component adds ``(wI, wQ)`` when its tap's replica bit is 0 and
subtracts it when the bit is 1, one sample at a time, and each of its I and Q
saturates to ``[-2^29, 2^29 - 1]`` after every addition. A saturation sets
ACC_SAT in the interval's record. The sums of a disabled component stay zero.
Every interval starts from zero sums. The sums can take 2,621,440 full-scale
samples without saturating.

Intervals cut the samples of a channel at epoch boundaries. The first interval
starts at ``m = 0``. An interval that starts at sample ``m_s`` with
``K_(m_s) = E L`` and has ``N`` epochs ends at the sample ``m_e`` for which
``K_(m_e + 1) = (E + N) L``, and the next interval starts at ``m_e + 1``. The
interval covers samples ``m_s`` to ``m_e``.

4.5 Primary codes
-----------------

A component's primary code comes from the code RAM when its MEMORY bit is set,
and from the generator otherwise.

A memory code has chip ``i`` in bit ``i mod 32`` of code RAM word
``(BASE + floor(i / 32)) mod 4096``.

The generator uses the code family ``F = FAMILY`` of the family table
(section 7.6), with ``n = STAGES`` (1 to 14), the feedback masks ``TAPS_A``
and ``TAPS_B`` and the short cycle ``SHORT_A``. Each of its two registers has
stages 1 to ``n``, stage ``j`` held in bit ``j - 1``. A step of a register
with mask ``T`` forms the XOR of every stage ``j`` with bit ``j - 1`` of
``T`` set, moves stage ``j - 1`` into stage ``j`` for ``j`` from ``n`` down to
2, and puts the XOR into stage 1. Chip ``i`` of the code (``0 <= i < L``) is
stage ``n`` of register A XOR stage ``n`` of register B, where

* register B holds INIT_B stepped ``i`` times;
* register A holds INIT_A stepped ``i`` times when SHORT_A is 0, and
  INIT_A stepped ``i mod SHORT_A`` times otherwise.

Both registers therefore return to their initial states at every epoch.

4.6 Secondary codes
-------------------

A component's secondary code has SEC_LEN chips (0 to 128). With SEC_LEN = 0
every secondary chip is 0. Otherwise the secondary chip of epoch ``e`` has the
index ``j = (SEC_START + e) mod SEC_LEN`` and is bit ``j mod 32`` of code RAM
word ``(SEC_BASE + floor(j / 32)) mod 4096``.

4.7 NCO words and commits
-------------------------

The words in force are the carrier word ``W``, the code rate ``R``, the
interval length ``N`` (1 to 32), the output shift and the tag. At ``S`` they
are CARR_WORD, CODE_RATE, N, SHIFT and TAG of the configuration. They change
only at the first sample of an interval, and then apply to every step taken
from that sample to the interval's last sample, to the interval's length, and
to its record.

A COMMIT stamped ``k`` applies at the first interval start ``m_s`` whose
sample ``n = S + m_s`` lies at or after ``256 (k + 1)``. When several commits
qualify at one interval start, the last accepted one applies. A commit applied
again changes nothing. Note that ``S`` is an interval start, so a commit to an
ARMED channel with ``256 (k + 1) <= S`` applies from the first interval.

4.8 Records
-----------

Every interval gives one record, unless the channel is stopped first
(section 5.3) or the FIFO is full (section 6.3). The record carries the
channel's state at the first sample of the next interval, ``m_e + 1``:

* SAMPLE, the sample index ``S + m_e + 1`` modulo 2^32;
* CODE_FRAC, ``P_(m_e+1) mod 2^32``;
* CARR_CYCLES, ``floor(Theta_(m_e+1) / 2^32) mod 2^32``;
* CARR_FRAC, ``Theta_(m_e+1) mod 2^32``;
* EPOCH, the epoch count at ``m_e + 1``.

The chip index there is 0. The sequence number SEQ is 0 for the first interval
after a START and steps by one for every interval, modulo 2^16, whether or not
its record is lost.

5 Channel control
=================

5.1 Channel states
------------------

A channel is in one of five states, readable as masks (section 7.4). They are
given in the following table.

=========== ==================================================================
State       Meaning
=========== ==================================================================
IDLE        Not in use; its configuration can be written
ARMED       Started and waiting for its start sample
RUNNING     Processing samples from ``S`` on
STOPPING    Stopped, until the block after the STOP's stamp is processed
MISSED      Its start sample lay outside the allowed range
=========== ==================================================================

The commands act by state as the following table gives. A refused command
changes nothing and returns pslverr with the code given.

========= ========================= ===========================================
Command   Accepted in               Effect
========= ========================= ===========================================
START     IDLE, MISSED              ARMED
STOP      ARMED, RUNNING            STOPPING
COMMIT    ARMED, RUNNING            Stores the staged words (section 5.4)
========= ========================= ===========================================

A command to a channel number of 48 or more is refused with CHANNEL, and one
in any other state with STATE.

5.2 START
---------

START arms a channel with its configuration. It is refused with CONFIG when
any of the following holds:

* DATA_EN and PILOT_EN are both 0;
* COMBINE is 1 and DATA_EN or PILOT_EN is 0;
* CODE_LEN is below 1,023 or above 10,230;
* N is 0 or above 32;
* CODE_RATE is 0x8000_0000 or more;
* for an enabled component: SPACING above 0x8000, SEC_LEN above 128,
  SEC_START not below SEC_LEN when SEC_LEN is above 0, or MEMORY = 0 with the
  family's STAGES 0 or above 14.

A START stamped ``k`` needs ``S`` at or after the first sample of block
``k + 2`` and less than 2^31 samples after it, that is
``(S - 256 (k + 2)) mod 2^32 < 2^31``. When that fails the channel goes to
MISSED while block ``k + 1`` is processed, produces nothing and raises
IRQ_STATUS.MISSED. Otherwise it stays ARMED until the block holding ``S`` has
been processed and then reads as RUNNING. Its records start with the first
interval at ``S``. A START clears any commit stored for the channel.

5.3 STOP
--------

A STOP stamped ``k`` ends the channel at the first sample of block ``k + 1``.
Every interval whose last sample lies in block ``k`` or earlier gives its
record. The unfinished interval is discarded. The channel reads as STOPPING
until block ``k + 1`` has been processed, at most 1,300 cycles after that
block fills, and then as IDLE. A STOP of an ARMED channel whose start sample
lies after block ``k`` gives no record. A channel that is STOPPING never goes
to MISSED and never raises IRQ_STATUS.MISSED, even when its start sample was
out of range.

5.4 COMMIT
----------

The host writes the carrier word, the code rate and the word holding N, SHIFT
and TAG into the staging registers (section 7.5) and then writes the channel
number to COMMIT. The commit stores all five values as one, so a channel never
uses half of an old set and half of a new one. It applies as section 4.7
gives, and the records show its TAG from the interval where it applies.

A COMMIT is refused with RANGE when the staged N is 0 or above 32 or the
staged code rate is 0x8000_0000 or more. A COMMIT to a channel whose previous
accepted COMMIT was stamped with either of the two blocks before the filling
block is refused with BUSY. A second COMMIT stamped with the same block as the
first replaces it. After a START, the channel's first COMMIT is never refused
with BUSY.

5.5 Configuration and family writes
-----------------------------------

A write to a channel's configuration is refused with STATE unless the
channel is IDLE or MISSED. A write to the family table is refused with STATE
while any channel is ARMED, RUNNING or STOPPING.

6 Combining and records
=======================

6.1 Scaling, rotation and combining
-----------------------------------

At the end of an interval, each of the twelve values (I and Q of the six sums)
becomes ``y = sat(round_shift(v, SHIFT), -32767, 32767)``. A clamp sets
OUT_SAT. The three data sums are then multiplied by ``j^ROTATION``:

* ROTATION 0: ``(I, Q)``; 1: ``(-Q, I)``; 2: ``(-I, -Q)``; 3: ``(Q, -I)``.

The rotated data sums ``D`` and the pilot sums ``P`` go into the record. With
COMBINE set, ``x = D_P.I P_P.I + D_P.Q P_P.Q`` (the real part of
``D_P conj(P_P)`` for the prompt sums, exact in 32 bits), ``s = +1`` when
``x >= 0`` and ``-1`` otherwise, and the combined sums are
``C_t = sat(P_t + s D_t, -32767, 32767)`` for early, prompt and late, in I and
Q. A clamp sets COMB_SAT. With COMBINE clear, ``x``, SIGN and the combined
sums are zero.

6.2 Record format
-----------------

A record is 16 words, given in the following table. A sum word holds I in
bits 15:0 and Q in bits 31:16, both two's complement.

===== ============= ======= ===================================================
Word  Name          Bits    Field
===== ============= ======= ===================================================
0     HEAD          5:0     CHANNEL
0     HEAD          11:8    TAG in force for the interval
0     HEAD          31:16   SEQ
1     FLAGS         0       ACC_SAT
1     FLAGS         1       OUT_SAT
1     FLAGS         2       COMB_SAT
1     FLAGS         3       SIGN, 1 when ``s = -1``
1     FLAGS         4       COMBINE
1     FLAGS         5       DATA_EN
1     FLAGS         6       PILOT_EN
1     FLAGS         31:16   EPOCH
2     X             31:0    ``x``, two's complement
3     SAMPLE        31:0    Sample index of the next interval's first sample
4     CODE_FRAC     31:0    Code fraction there
5     CARR_CYCLES   31:0    Carrier cycles there
6     CARR_FRAC     31:0    Carrier fraction there
7-9   DATA_E/P/L    31:0    Rotated data sums
10-12 PILOT_E/P/L   31:0    Pilot sums
13-15 COMB_E/P/L    31:0    Combined sums
===== ============= ======= ===================================================

Unused bits are zero.

6.3 Record FIFO
---------------

The FIFO holds 128 records. The host reads the head record through the
16-word RECORD window and drops it with a write to POP. The records of one
channel leave in sequence order, and every record of an interval whose last
sample lies in block ``b`` leaves before any record of block ``b + 1``. Their
order within a block is free. A record that finds the FIFO full is dropped. A
dropped record sets its LOST bit in its own cycle and raises
IRQ_STATUS.OVERFLOW in the cycle after it. A POP that completes in the cycle
in which a record arrives at a full FIFO frees its entry first, so that record
is kept.

7 Registers
===========

The registers sit on APB4 with 32-bit data. The address map is given in the
following table, with byte addresses.

=============== ================ ==== ==================================================
Address         Name             Type Description
=============== ================ ==== ==================================================
0x0000          ID               RO   Identity
0x0004          START            WO   Start a channel
0x0008          STOP             WO   Stop a channel
0x000C          COMMIT           WO   Commit the staged words to a channel
0x0010          POP              WO   Drop the head record
0x0014          STATUS           RO   Record count
0x0018          SAMPLE_COUNT     RO   Sample counter
0x001C          THRESHOLD        RW   Record count that raises the interrupt
0x0020          IRQ_ENABLE       RW   Interrupt enables
0x0024          IRQ_STATUS       RW1C Interrupt status
0x0028          ERROR            RO   Code of the last refused access
0x0030          STAGE_CARR       RW   Staged carrier word
0x0034          STAGE_RATE       RW   Staged code rate
0x0038          STAGE_CTRL       RW   Staged N, SHIFT and TAG
0x0040-0x0064   state masks      RO   IDLE, ARMED, RUNNING, STOPPING, MISSED
0x0068-0x006C   LOST             RW1C Channels that lost a record
0x0080-0x00BC   FAMILY0-7        RW   Code family table
0x0100-0x013C   RECORD           RO   Head record, 16 words
0x1000-0x1BFF   CHANNEL0-47      RW   Channel configuration, 16 words each
0x4000-0x7FFF   CODE             RW   Code RAM, 4,096 words
=============== ================ ==== ==================================================

7.1 Bus behaviour
-----------------

Every register resets to zero except ID, and bits that no table names read as
zero. Address bits 1:0 are ignored, and
pstrb is ignored, so every write writes the whole word. A write to a read-only
register is ignored without an error, and reading a write-only register
returns zero. An address outside the map, including the unused words inside
it, is refused with ADDRESS. pslverr is valid with pready and marks a refused
access. A refused write changes nothing, and a refused read returns zero.
Every refusal writes its code into ERROR and sets IRQ_STATUS.ERROR.

Register writes complete with no wait state and register reads with one. The
other accesses wait as the following table gives, counting the cycles of the
access phase with pready low.

======================================= ===========
Access                                  Wait cycles
======================================= ===========
Register read, RECORD read              1
RECORD read or POP just after a POP     at most 4
Channel configuration read or write     at most 16
START                                   at most 16
CODE read or write                      at most 64
======================================= ===========

7.2 Global registers
--------------------

The global register fields are given in the following table.

============ ======= ===================================================================
Register     Bits    Field
============ ======= ===================================================================
ID           31:16   0x5054
ID           15:12   Version major, 1
ID           11:8    Version minor, 0
ID           7:0     Channels, 48
START        5:0     CHANNEL to start
STOP         5:0     CHANNEL to stop
COMMIT       5:0     CHANNEL to commit to
POP          any     A write drops the head record (refused with EMPTY when there is none)
STATUS       7:0     COUNT, records in the FIFO (0 to 128)
SAMPLE_COUNT 31:0    Sample counter ``SC``
THRESHOLD    7:0     Record count threshold
IRQ_ENABLE   4:0     Enables of RECORDS, OVERFLOW, MISSED, RATE and ERROR
IRQ_STATUS   0       RECORDS, COUNT is at least THRESHOLD and above 0 (read only)
IRQ_STATUS   1       OVERFLOW, a record was dropped (write 1 to clear)
IRQ_STATUS   2       MISSED, a channel went to MISSED (write 1 to clear)
IRQ_STATUS   3       RATE, a strobe was ignored (write 1 to clear)
IRQ_STATUS   4       ERROR, an access was refused (write 1 to clear)
ERROR        3:0     Error code of the last refused access (section 8)
============ ======= ===================================================================

The interrupt is ``irq = |(IRQ_STATUS & IRQ_ENABLE)``. A source that is
raised in the cycle of a write that clears it stays set.

7.3 Commands
------------

START, STOP and COMMIT take the channel number in bits 5:0, and the other
bits are ignored. Each is accepted or refused as section 5 gives.

7.4 State masks and LOST
------------------------

Each mask has bit ``c`` for channel ``c``: channels 0 to 31 in the first word
and 32 to 47 in bits 15:0 of the second. The masks are given in the following
table. Exactly one of the five state masks has each channel's bit set.

======= ============ ====================
Address Name         Channels
======= ============ ====================
0x0040  IDLE_LO      0 to 31
0x0044  IDLE_HI      32 to 47
0x0048  ARMED_LO     0 to 31
0x004C  ARMED_HI     32 to 47
0x0050  RUNNING_LO   0 to 31
0x0054  RUNNING_HI   32 to 47
0x0058  STOPPING_LO  0 to 31
0x005C  STOPPING_HI  32 to 47
0x0060  MISSED_LO    0 to 31
0x0064  MISSED_HI    32 to 47
0x0068  LOST_LO      0 to 31
0x006C  LOST_HI      32 to 47
======= ============ ====================

A write of ones to LOST clears those bits. A bit set by a dropped record in
the cycle of the write stays set.

7.5 Staging registers
---------------------

The staging registers keep their values after a COMMIT. Their fields are given
in the following table.

=========== ======= ====================================================
Register    Bits    Field
=========== ======= ====================================================
STAGE_CARR  31:0    Carrier word, signed
STAGE_RATE  31:0    Code rate
STAGE_CTRL  5:0     N, epochs per interval (1 to 32)
STAGE_CTRL  12:8    SHIFT, output shift (0 to 31)
STAGE_CTRL  19:16   TAG, returned in the records
=========== ======= ====================================================

7.6 Family table
----------------

Family ``f`` (0 to 7) has two words at ``0x0080 + 8 f``. Their fields are
given in the following table. Section 9 gives the settings of the common
codes.

======== ======= ===================================================
Word     Bits    Field
======== ======= ===================================================
0        13:0    TAPS_A, feedback mask of register A
0        29:16   TAPS_B, feedback mask of register B
1        3:0     STAGES, register length (1 to 14)
1        29:16   SHORT_A, short cycle of register A (0 for none)
======== ======= ===================================================

7.7 Record window
-----------------

Word ``w`` of RECORD (``0x0100 + 4 w``) reads word ``w`` of the head record,
or zero when the FIFO is empty.

7.8 Channel configuration
-------------------------

Channel ``c`` has 16 words at ``0x1000 + 0x40 c``. Their fields are given in
the following table. Bits that the table does not name read as zero, and a
word that has not been written since reset reads as zero. Words 8 to 11
configure the data component and words 12 to 15 the pilot component, in the
same layout.

===== ============= ======= ================================================
Word  Name          Bits    Field
===== ============= ======= ================================================
0     CTRL          0       PORT, ADC port
0     CTRL          1       DATA_EN
0     CTRL          2       PILOT_EN
0     CTRL          3       BOC, sine-phased BOC(1,1) subcarrier
0     CTRL          4       COMBINE
0     CTRL          9:8     ROTATION of the data sums (section 6.1)
0     CTRL          29:16   CODE_LEN ``L``, 1,023 to 10,230 chips
1     INTERVAL      5:0     N, epochs per interval (1 to 32)
1     INTERVAL      12:8    SHIFT, output shift
1     INTERVAL      19:16   TAG
2     START         31:0    Start sample ``S``
3     EPOCH         15:0    START_EPOCH, epoch count at ``S``
4     CODE_FRAC     31:0    Code fraction at ``S``
5     CARR_FRAC     31:0    Carrier fraction at ``S``
6     CARR_WORD     31:0    Carrier word, signed
7     CODE_RATE     31:0    Code rate
8     CODE          0       MEMORY, 1 for a code RAM code
8     CODE          6:4     FAMILY of the generator
8     CODE          27:16   BASE, code RAM word of chip 0
9     INIT          13:0    INIT_A
9     INIT          29:16   INIT_B
10    SEC           11:0    SEC_BASE, code RAM word of secondary chip 0
10    SEC           23:16   SEC_LEN, 0 to 128
10    SEC           30:24   SEC_START, secondary index at ``S``
11    SPACING       15:0    SPACING, 0 to 0x8000 in units of 2^-16 chip
===== ============= ======= ================================================

7.9 Code RAM
------------

Word ``a`` (0 to 4,095) of the code RAM sits at ``0x4000 + 4 a``. Memory codes
and secondary codes share it, and the host chooses where each goes. A write
to a word that a running channel uses reaches the channel from its next fetch
of that word. The order between such a write and the fetch is free.

8 Errors
========

The error codes are given in the following table.

==== ========= ==================================================================
Code Name      Cause
==== ========= ==================================================================
1    ADDRESS   Address outside the map
2    CHANNEL   START, STOP or COMMIT to a channel number of 48 or more
3    STATE     Command, configuration write or family write in the wrong state
4    CONFIG    START with an illegal configuration (section 5.2)
5    RANGE     COMMIT with an illegal staged N or code rate
6    BUSY      COMMIT within two blocks of the previous one (section 5.4)
7    EMPTY     POP with the FIFO empty
==== ========= ==================================================================

The checks of a command run in the order CHANNEL, STATE, then CONFIG for a
START or RANGE and BUSY for a COMMIT, and the first that fails gives the code.

9 Code family settings
======================

The following table gives the family settings of the common codes. Section
4.5 defines the registers.

============== ====== ======== ======== ======= ============ ===================================
Code           STAGES TAPS_A   TAPS_B   SHORT_A INIT_A       INIT_B
============== ====== ======== ======== ======= ============ ===================================
GPS C/A        10     0x0204   0x03A6   0       0x3FF        G2 after ``1023 - d`` steps from 0x3FF
GPS L5 I, Q    13     0x1B00   0x18ED   8190    0x1FFF       XB after the code advance from 0x1FFF
Galileo E5a    14     0x20A1   0x28D8   0       0x3FFF       Register 2 start value
============== ====== ======== ======== ======= ============ ===================================

For GPS C/A, ``d`` is the PRN's G2 delay in chips (IS-GPS-200, table 3-Ia),
and ``L`` is 1,023. For GPS L5 the code advance of XB is that of the PRN and
component (IS-GPS-705, table 3-1a), and ``L`` is 10,230. For Galileo E5a I
and Q, INIT_B is the octal start value of register 2 for the PRN and component
(Galileo OS SIS ICD, section 3.5), read with its least significant bit as
stage 1, and ``L`` is 10,230. GPS L5 and Galileo E5a I and Q each use one
family for both components, since only INIT_B differs between them.
