===============================
Pasilla-ACQ design review
===============================

1 Findings
==========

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
       by a sample that is never selected, so there            filter dumps right after sweeping it. Clear
       is no dump, no report and no job end.                   sweeps run only after reset and abort.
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
