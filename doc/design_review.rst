===============================
Pasilla design review
===============================

1 Pasilla-ACQ findings
======================

The architecture was reviewed before any RTL was written, by readers who had
only the requirements and the architecture. Each finding below was shown with a
concrete failing case and has been fixed in the architecture and in the
interface specification. The covering tests are top-level tests of
``dv/tb`` and are described in the test plan.

The findings, their fixes and their tests are given in the following table.

=====  ============================================  ========  ==============================================  ==========================
Item   Failing case                                  Severity  Fix                                             Covering test
=====  ============================================  ========  ==============================================  ==========================
DR-1   One BPSK(10) pass with P = 13, K = 8 and an   High      The schedule tags the last sample of every      bpsk10_single,
       empty queue. The last partial is closed only            partial, interval, pass and job, and the        back_to_back_jobs
       by a sample that is never selected, so there            filter dumps the partial from the sweep of
       is no dump, no report and no job end.                   that sample.
DR-2   Job A (P = 13, magnitude shift 5, X = 3) is   High      An interval descriptor with the job's settings  back_to_back_jobs
       followed by job B (P = 16, shift 2, X = 0).             travels with the last dump of each interval
       A's last interval is processed with B's                 through the FFT, accumulation and peak search.
       settings and reported under B's tag.                    The dump shift is latched at a job's first
                                                               sample.
DR-3   BPSK(10), K = 1, 20 code steps, the host not  High      The job's sample count never stops. A held      host_backpressure
       reading. A held pass starts off the code                pass starts at the first interval boundary
       grid, and 30% of the code is never searched.            after an entry is free and its window has been
                                                               loaded for that boundary.
DR-4   A C/A job and a direct-BOC job on one port    Medium    Two tap banks per port. A job names its bank    ca_then_boc,
       share one filter, so one of them loses power            and carries its pre-sum and output shift. A     back_to_back_jobs (two
       or folds in noise.                                      write to a bank in use is refused with          banks), errors (refusal)
                                                               BANK_BUSY.
DR-5   Tags 12 then 3, or 255 then 0. Reports leave  Medium    Each job gets a 3-bit sequence number at its    abort_queued (tags 0x42
       in order, yet an order check on tags fails.             start. The order invariant uses it, and tags    then 0x41) and the
                                                               are payload.                                    sequence check of every
                                                                                                               test
DR-6   E1 direct BOC with four periods per interval  High      The cap is dropped. Filter sums saturate at     boc_saturation,
       is refused by a 4,095-sample cap on a                   plus and minus 32,767 and set ACC_SAT.          errors (acceptance)
       partial.
DR-7   P = 13, dump shift 2, a 55 dB-Hz satellite.   High      The dump saturates to plus and minus 127 and    strong_signal
       Dumps above 127 wrap, and the strongest                 sets DUMP_CLIP.
       satellite is spread across the bins.
C1     The next job starts while the previous job's  High      A job starts only after the filter has swept    back_to_back_jobs
       last sample is still in the FIR, so the                 the previous job's last sample (STATUS.BUSY).
       start clears the history under it.
C2     Several aborts arrive during one FFT run,     Medium    A descriptor FIFO sits ahead of the FFT. An     abort_burst, unit tests
       and their descriptors overtake or overwrite             interval that loses a dump is absorbed, so at   fft:short, fft:full and
       each other. Intervals shorter than the FFT              most one interval waits to be read, and pass    peak:overrun, proof
       read overflow a FIFO of 8 in the same way.              ends and aborts are bounded by the 8 result     pa_fft_reader_order
                                                               reservations. The FIFO never holds more than
                                                               9 descriptors and has 9 entries.
C3     A first pass delayed by a full result FIFO    High      A job starts only with its first entry          first_pass_held
       starts at an unknown n, so its secondary                reserved and its window loaded, so pass 0
       code phase is unknown.                                  always starts at n = 0.
C4     An abort meant for one job ends the next      Medium    ABORT carries the sequence number and is        abort_queued
       one, which has started in the meantime.                 refused with ABORT_SEQ unless that job is
                                                               running.
=====  ============================================  ========  ==============================================  ==========================

The matched filter's change to dump each partial from the sweep of its last
sample, in place of a dump sweep after it, was reviewed in the same way from
the requirements, the architecture, the interface specification and the plan
of the change. The reviewer recomputed the sample FIFO's bound, 16 N_I + 1
cycles per interval and a report latency of about 16,550 cycles, and found
them to close. Its findings are given in the following table, with the unit
tests of ``dv/unit/mf`` and the assertions of the filter's bound checker that
cover them.

=====  ============================================  ========  ==============================================  ==========================
Item   Failing case                                  Severity  Fix                                             Covering test
=====  ============================================  ========  ==============================================  ==========================
MF-1   A dump shift of 0 shifts by -1, and a sum of  Medium    A dump shift of 0 neither shifts nor rounds,    mf:round_edge (sums of
       32,767 at a dump shift of 1 rounds to                   and the round is taken in 17 bits before the    plus and minus 32,767 at
       32,768 and dumps as -127.                               clamp.                                          shifts 0 and 1)
MF-2   A last sample's folds 12 to 15 are still in   Low       The first and last flags, the kind and the      rows_part_index of the
       flight when the next partial's first sample             partial index travel with each fold from its    filter checker, mf:fast
       starts. Flags taken from the sweep would add            read to its row.                                (one sample a partial)
       them onto zero or send them as the next
       partial.
MF-3   The FIFO bound was argued up to a resampler   Low       The bound is argued up to 0x411F_F000 and       mf:fast (seeds 1 and 2,
       word of 0x4110_0000, and a descriptor's idle            allows the step of two. The FIFO holds at most  word 0x411F_F000),
       cycle followed by a 15-cycle gap raises the             one sample at every word the specification      sample_fifo_no_overflow
       lag by two.                                             allows.
MF-4   Section 9 of the specification still counts   Low       Section 9 gives 16 cycles a sample and one      partials_sustained
       16 cycles for a dump sweep after every                  more an interval.
       partial.
MF-5   The plan let an end token both read and       Low       An end token takes 16 cycles, toggles the       ram_write_from_sample,
       write the accumulators and touch neither.               ping-pong half and touches neither the RAM nor  ram_read_continues_partial
                                                               the window.                                     of the filter checker
=====  ============================================  ========  ==============================================  ==========================

2 Pasilla-TRK findings
======================

The tracker's architecture was reviewed in the same way before its RTL was
written, by a reader who had only the requirements and the architecture. The
budgets that were recomputed and found to close are the 1,280 processing
cycles per block, the bank hazard of the block buffer, 12 dumps in 48 cycles
inside the gap, a record latency of about 2,600 cycles against 3,000, about
0.39 code RAM reads a cycle and about 272 kbit of macros against 320. Each
finding below was shown with a concrete failing case and has been fixed in the
architecture and in the interface specification. The covering tests are
top-level tests of ``dv/trk/tb`` unless a unit testbench is named.

The findings, their fixes and their tests are given in the following table.

=====  ============================================  ========  ==============================================  ==========================
Item   Failing case                                  Severity  Fix                                             Covering test
=====  ============================================  ========  ==============================================  ==========================
TR-1   The pending update of 78 bits spans two       High      A commit is written as one row of 84 bits in    commit_gaps (commits aimed
       64-bit configuration rows. Lanes read the               one cycle and read as one row in one cycle.     at every cycle of every
       two rows four cycles apart, so a commit                                                                 gap), the whole-row
       between the reads loads the old NCO words                                                               assertion of the channel
       under the new tag, N and shift.                                                                         memory checker and its
                                                                                                               proof pa_trk_chanmem_commit
TR-2   Channel A (lane 0, slot 3) ends an interval   Medium    The lane detects the end from the NCO step      stamps, block_edges, and
       on sample 255 of block b. Dumped at the next            after the interval's last sample and dumps in   the block order check of
       interval's first sample, its record leaves              the block that holds it. An interval that ends  every test
       after that of channel B (slot 0), whose                 before a STOP gives its record.
       interval ends in block b + 1.
TR-3   A STOP issued while slot-0 channels are       High      Every command is stamped with the filling       stamps (commands in the
       loaded for the next block drops a slot-3                block and applies from the next block. A        last cycle before a block
       channel's finished interval with no record,             STOPPING state refuses configuration writes     fills and the first after,
       while a slot-0 channel keeps its record.                and a new START until that block is processed.  on every slot), stop_start
TR-4   Twelve E1 B/C channels in slot 0 started at   High      The start sample must lie at or after the       memory_start, start_edges,
       the first sample of the next block need 60              first sample of block k + 2, the armed channel  late_tap_start (late tap
       to 84 reads in one gap, and the state lacks             fetches its first words during block k + 1,     on chip L - 1 at S)
       the previous chips that the late tap needs.             and the state keeps previous, current and next
                                                               chips.
TR-5   GPS C/A with N = 32 at -4 kHz gives an        Medium    No interval-length refusal. The sums take       long_interval (N = 32 at
       interval of 2,618,887 samples against the               2,621,440 full-scale samples in 30 bits and     -10 kHz, from START and
       32 ms limit of 2,618,880, so START or a loop            saturate beyond, with a flag in the record.     from a commit),
       update is refused.                                                                                      acc_saturation, lane unit
                                                                                                               test saturation
TR-6a  A sum saturated to -32,768 and rotated by 90  Low       Sums saturate symmetrically to plus and minus   combiner unit test
       or 180 degrees overflows 16 bits.                       32,767 before the rotation.                     negative, saturation
TR-6b  All 48 components requesting a word and a     Low       The bound is 48 cycles against the 64-cycle     fetch_burst, fetch_burst48
       secondary chip in one cycle break a 32-cycle            fetch deadline, and host accesses wait at most  (all 48 requests), the
       service bound.                                          64 cycles.                                      service-bound assertions
                                                                                                               of the code RAM checker
                                                                                                               and the proof pa_trk_code
=====  ============================================  ========  ==============================================  ==========================

3 Pasilla-MIT findings
======================

The architecture of the mitigation front end was reviewed in the same way
before its RTL was written. Each finding below was shown with a concrete
failing case and fixed in the architecture and in the specification
``doc/mit_interface.rst``. The covering tests are top-level tests of
``dv/mit/tb``, unit tests of ``dv/mit/unit`` and the trials of
``dv/mit/targets.mk``, described in the test plan ``doc/mit_test_plan.rst``.
MR-8 was found later by the one-tone trial and changed the escape rule of the
run limit.

The findings, their fixes and their tests are given in the following table.

=====  ============================================  ========  ==============================================  ==========================
Item   Failing case                                  Severity  Fix                                             Covering test
=====  ============================================  ========  ==============================================  ==========================
MR-1   A 30 dB tone switched on under the adaptive   High      A blanking run that reaches the host limit L    run_limit, mit_blank
       threshold holds every sample over, over                 ends. The effective over flags are cleared and  run_limit, trial tone
       samples never update the mean, and the port             the mean adapts on every sample of the escape.
       stays blanked until it is enabled again.                Each such run raises BLANK_LONG.
MR-2   Stage 1 locked on a 30 dB L5 tone at s = 5    High      A blanked sample enters a stage as its own      blank_carry, pulses_tone,
       under DME pulses: zeros through each                    prediction 2^-s q, so f = q and y = 0, with no  mit_notch blanking,
       blanking window drain f by 6e-11, and the               update of z or of the level of f.               trial pulses_tone
       whole tone passes after every window.
MR-3   A bound of 1 - 2^-12 on abs(z)^2 caps the     High      The bound is 1 - 2^-16, the weight of the last  z_bound, mit_notch bound,
       notch depth at -36 dB (s = 7) and discards              fraction bit of z, and an update past it is     trials tone and mixed,
       most updates at the bound, frequency part               scaled back radially and never discarded. The   the bound assertion of
       included.                                               scale-back is shown to stay within the bound.   pa_mit_notch_check
MR-4   W = 10, P = 127: a host reads the sequence    Medium    The sequence number steps to an odd value when  snapshot_reads (reads
       number, an input figure of the new window,              the window mark enters the chains and to an     started in every cycle
       a requantizer figure of the old one, and the            even value when it has left both. A read is     around a window end)
       same number again, and keeps a mixed set.               kept only between equal even numbers.
MR-5   An APPLY marks sample 5,000 and the ADC       Medium    BUSY lasts 127 accepted strobes plus D cycles.  immediate_stopped
       stops at 5,040. BUSY never clears, so even              An IMMEDIATE APPLY is accepted while busy. It
       an APPLY that disables the port is refused.             drops the mark, loads every unit at once and
                                                               empties the delay line.
MR-6   P = 0 on port 0 and P = 60 on port 1 delay    Low       Both ports are delayed by a fixed 127 samples,  two_p, change_p_s
       the two bands by different amounts, a 733 ns            and the over flags are tapped 127 - P samples
       bias that changes with P.                               behind the input, so P changes with no flush.
MR-7   s changed from 7 to 5 on a locked stage       Low       At the marked sample f is rescaled by the       s_change, change_p_s,
       leaves f at 126 A, and y is 39 dB above the             change of s and the level of f by the same      mit_notch pole
       noise for about 32 samples.                             factor.
MR-8   One tone at 30 dB under the adaptive          High      The escape lasts while the envelope is above    trial tone, run_limit
       threshold: the escape ended at the first                half the threshold, so it ends with the
       sample below the threshold, with the mean               threshold at twice the envelope.
       just at the tone's envelope, whose ripple
       started a new run at once. The port stayed
       blanked for about 40,000 samples.
=====  ============================================  ========  ==============================================  ==========================
