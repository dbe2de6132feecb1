// ============================================================================
// pa_tb_corners.svh : tiered-code and direct-BOC corner cases at full size
// ============================================================================

// ----------------------------------------------------------------------------
// E1 signal and jobs
// ----------------------------------------------------------------------------
localparam int  E1_CODE_LEN      = 4092;
localparam int  E1_SEC_LEN       = 25;
localparam int  E1_START_CHIP    = 2400;
localparam real E1_CHIP_RATE     = 1.023e6;
localparam real E1_CARRIER_RATIO = 1540.0;
localparam real E1_CENTER        = -2500.0;
localparam real E1_DOPPLER       = -2250.0;

// Word of `hz` at a rate of 81.84 MHz over 2^32, signed
function automatic bit [31:0] frequency_word(real hz);
  return 32'(longint'($floor(hz / ADC_RATE * 4294967296.0 + 0.5)));
endfunction

// Direct BOC(1,1) at 1.023 Mcps and six samples a chip (6.138 Msps), with
// the code Doppler of the carrier center
function automatic pa_tb_job e1_direct_job(string name, int tag, int npart, int intervals,
                                           int presum);
  real group = real'(1 << presum);
  pa_tb_job job = new_job(name, tag, 0, E1_CODE_LEN, npart, intervals);
  job.mode        = MODE_BOC_DIR;
  job.presum      = presum;
  job.rate        = frequency_word(6.0 * E1_CHIP_RATE * group);
  job.cdopp_start = frequency_word(6.0 * E1_CENTER / E1_CARRIER_RATIO * group);
  job.carr_start  = frequency_word(E1_CENTER);
  job.excl        = 3;
  return job;
endfunction

// Side-band BOC(1,1) at two samples a chip (2.046 Msps from the 10.23 Msps of
// pre-sum 8), with the lobes 1.023 MHz either side of the carrier
function automatic pa_tb_job e1_sideband_job(string name, int tag, int npart, int intervals);
  pa_tb_job job = new_job(name, tag, 0, E1_CODE_LEN, npart, intervals);
  job.mode        = MODE_BOC_SIDE;
  job.presum      = 3;
  job.rate        = frequency_word(2.0 * E1_CHIP_RATE * 8.0);
  job.cdopp_start = frequency_word(2.0 * E1_CENTER / E1_CARRIER_RATIO * 8.0);
  job.carr_start  = frequency_word(E1_CENTER);
  job.lobe        = frequency_word(E1_CHIP_RATE);
  job.excl        = 3;
  return job;
endfunction

// Input samples by which the pre-sum and a symmetric FIR delay the signal
function automatic real filter_delay(pa_tb_job job);
  real group = real'(1 << job.presum);
  return (group - 1.0) / 2.0 + real'(host.ntaps_shadow[job.port][job.tap_bank]) / 2.0 * group;
endfunction

// BOC satellite at the E1 chip rate and code Doppler, placed at hypothesis
// `hyp` of a job's pass 0 that starts at `start`
function automatic pa_tb_satellite place_e1(pa_tb_job job, pa_tb_code code, real hyp, real cn0,
                                            longint start);
  real rate = E1_CHIP_RATE + E1_DOPPLER / E1_CARRIER_RATIO;
  real phase = (hyp + real'(job.code_offset(0))) / job.spc() + real'(job.sec_start) * job.code_len;
  pa_tb_satellite satellite = new(job.port, code, rate, 0.0, E1_DOPPLER, cn0, 1);
  satellite.chip_phase    = phase - rate * (real'(start) - filter_delay(job)) / ADC_RATE;
  satellite.carrier_phase = rng.uniform() * 6.283185307179586;
  plant.add_satellite(satellite);
  return satellite;
endfunction

// SEC_START that matches a placed satellite at a job's pass-0 start, and
// the hypothesis at which the satellite then lies
function automatic void aim_e1(pa_tb_job job, pa_tb_satellite satellite, longint start,
                               output real hyp);
  real tiered = real'(job.code_len) * (job.sec_len_m1 + 1);
  real chips = satellite.phase_at(real'(start) - filter_delay(job)) -
      real'(job.code_offset(0)) / job.spc();
  int  period;
  chips         = chips - tiered * $floor(chips / tiered);
  period        = int'($floor(chips / job.code_len));
  job.sec_start = period;
  hyp           = (chips - real'(period) * job.code_len) * job.spc();
endfunction

// Top peak of pass 0 within one hypothesis and one bin of the satellite.
// Replica sample E_c + h stands for the code phases from its own start up to
// the next sample, so the satellite's hypothesis is the whole part of the
// truth point, and a band-limited peak is centered half a hypothesis below
// that point.
function automatic void check_found_sample(pa_tb_job_context found, pa_tb_satellite satellite,
                                           string what);
  pa_tb_pass_result result;
  real              hyp;
  real              bin;
  int               expected;
  if (found == null || found.results.size() == 0) begin
    pa_tb_log::error($sformatf("%s: no replayed result of pass 0", what));
    return;
  end
  result = found.results[0];
  pa_tb_truth(found.job, 0, result.start_index, result.first_sample, satellite, hyp, bin);
  expected = int'($floor(hyp));
  pa_tb_log::info($sformatf(
                  "%s: top %0d at h %0d bin %0d, satellite at h %0d (truth point %.2f) bin %.2f",
                  what,
                  result.value[0],
                  result.hyp[0],
                  result.bin[0],
                  expected,
                  hyp,
                  bin
                  ));
  pa_tb_log::check(
      result.hyp[0] >= expected - 1 && result.hyp[0] <= expected + 1 &&
      pa_tb_near(result.bin[0], bin, 1.0, 16.0), $sformatf(
      "%s: top peak at h %0d bin %0d, satellite at h %0d bin %.2f",
      what,
      result.hyp[0],
      result.bin[0],
      expected,
      bin
      ));
endfunction

// ----------------------------------------------------------------------------
// Secondary chip changes
// ----------------------------------------------------------------------------
// With one primary period per interval, the interval of hypothesis h holds
// replica samples r0 to r0 + N_I - 1, r0 = first_n + E_c + h. Exactly one
// period starts in it, at offset N_I - (r0 mod N_I), unless r0 is itself a
// period start. The secondary chip changes there when the chips of periods
// floor(r0 / N_I) and the next one differ.
function automatic int secondary_change(pa_tb_job job, int pass, longint first_n, int h);
  longint period = longint'(job.code_len) * job.spc();
  longint first_r = first_n + job.code_offset(pass) + h;
  longint into = first_r % period;
  longint q = first_r / period;
  int     length = job.sec_len_m1 + 1;
  bit     chip_before = job.sec_code[int'((job.sec_start + q) % length)];
  bit     chip_after = job.sec_code[int'((job.sec_start + q + 1) % length)];
  if (into == 0 || chip_before == chip_after) return -1;
  return int'(period - into);
endfunction

// Every hypothesis of every interval of pass 0 must see a secondary chip
// change strictly inside the interval
function automatic void check_changes(pa_tb_job_context found, pa_tb_satellite satellite,
                                     string what);
  pa_tb_job job;
  longint   first_n;
  int       missing = 0;
  int       ends      [MAX_PARTIALS];
  real      satellite_hyp;
  real      satellite_bin;
  if (found == null || found.results.size() == 0) return;
  job     = found.job;
  first_n = found.results[0].first_sample;
  pa_tb_log::check(job.periods_m1 == 0 && job.interval_length() == job.code_len * job.spc(),
                   $sformatf("%s: an interval is not one primary period", what));
  for (int interval = 0; interval < job.intervals(); interval++) begin
    longint interval_n = first_n + longint'(interval) * job.interval_length();
    for (int h = 0; h < NUM_HYP; h++) begin
      int offset = secondary_change(job, 0, interval_n, h);
      if (offset <= 0 || offset >= job.interval_length()) missing++;
    end
  end
  pa_tb_log::check(missing == 0, $sformatf(
                   "%s: %0d hypothesis intervals see no secondary chip change inside", what,
                   missing));

  // Where the satellite's own change falls
  pa_tb_truth(job, 0, found.results[0].start_index, first_n, satellite, satellite_hyp,
              satellite_bin);
  found.model.partial_ends(ends);
  for (int interval = 0; interval < job.intervals(); interval++) begin
    int offset = secondary_change(
        job, 0, first_n + longint'(interval) * job.interval_length(), int'($floor(satellite_hyp))
    );
    int partial = 0;
    while (partial < job.npart - 1 && ends[partial] < offset) partial++;
    pa_tb_log::info($sformatf(
                    "%s: interval %0d, secondary chip change at sample %0d of %0d (partial %0d)",
                    what,
                    interval,
                    offset,
                    job.interval_length(),
                    partial
                    ));
  end
endfunction

// ----------------------------------------------------------------------------
// tiered_e1
// ----------------------------------------------------------------------------
// A 25 x 4,092 tiered code at 1.023 Mcps, one 4 ms period per interval,
// searched first in direct BOC(1,1) and then in side-band mode, on one
// satellite. START_CHIP puts a period boundary, and with it a secondary chip
// change, inside every interval of every hypothesis.
task automatic test_tiered_e1();
  pa_tb_code             code;
  pa_tb_job              direct;
  pa_tb_job              sideband;
  pa_tb_satellite        satellite;
  int                    direct_taps  [];
  int                    sideband_taps[];
  int                    first_chip;
  longint                start_direct;
  longint                start_sideband;
  real                   sideband_hyp;
  bit                    accepted;
  int                    error_code;
  pa_tb_job_context      found;
  int                    index        = 0;
  setup(7_200_000);
  code = pa_tb_code::tiered(E1_CODE_LEN, E1_SEC_LEN, rng);

  // Five alternating secondary chips from SEC_START give a chip change in
  // both intervals of both jobs, the side-band job starting two periods on
  first_chip = rng.range(0, E1_SEC_LEN - 1);
  for (int s = 1; s < 5; s++)
  code.secondary[(first_chip+s)%E1_SEC_LEN] = code.secondary[first_chip] ^ s[0];
  host.load_code(0, code);

  // About 2.5 MHz of the 40.92 Msps pre-summed rate, and 1 MHz of 10.23 Msps
  lowpass_taps(32, 2.5e6 / 40.92e6, 64, direct_taps);
  lowpass_taps(16, 1.0e6 / 10.23e6, 60, sideband_taps);
  host.load_taps(0, 0, direct_taps);
  host.load_taps(0, 1, sideband_taps);

  direct                  = e1_direct_job("E1 tiered direct BOC", 8'hA1, 12, 2, 1);
  direct.out_shift        = fit_shift(direct_taps, direct.presum);
  direct.start_chip       = E1_START_CHIP;
  direct.start_sample     = 2;
  direct.sec_len_m1       = E1_SEC_LEN - 1;
  direct.sec_start        = first_chip;
  for (int s = 0; s < E1_SEC_LEN; s++) direct.sec_code[s] = code.secondary[s];
  sideband                = e1_sideband_job("E1 tiered side-band", 8'hA2, 12, 2);
  sideband.tap_bank       = 1;
  sideband.out_shift      = fit_shift(sideband_taps, sideband.presum);
  sideband.dump_shift     = 3;
  sideband.start_chip     = E1_START_CHIP;
  sideband.start_sample   = 1;
  sideband.sec_len_m1     = E1_SEC_LEN - 1;
  sideband.sec_code       = direct.sec_code;

  start_direct = predict_start(direct);
  satellite    = place_e1(direct, code, 415.5, 45.0, start_direct);

  // The direct job is refused in the minimal build, and the side-band job
  // then starts at once
  host.submit(direct, accepted, error_code);
  if (BOC_DIRECT_EN) begin
    pa_tb_log::check(accepted, $sformatf("direct-BOC job refused with %0d", error_code));
    start_sideband = start_direct + longint'(input_span(direct, 1)) +
        ((longint'(1) << 31) + sideband.code_word(0) - 1) / sideband.code_word(0) * 8;
  end else begin
    pa_tb_log::check(!accepted && error_code == ERR_ABSENT, $sformatf(
                     "direct-BOC job in the minimal build: accepted %0d code %0d", accepted,
                     error_code));
    start_sideband = predict_start(sideband);
  end
  aim_e1(sideband, satellite, start_sideband, sideband_hyp);
  pa_tb_log::info($sformatf("side-band job aimed at SEC_START %0d, satellite near h %.1f",
                            sideband.sec_start, sideband_hyp));
  pa_tb_log::check(sideband_hyp >= 16.0 && sideband_hyp <= 1008.0, $sformatf(
                   "side-band satellite at h %.1f, outside the pass", sideband_hyp));
  host.submit_ok(sideband);
  wait_idle(7_000_000);

  if (BOC_DIRECT_EN) begin
    found = job_context(index++);
    check_reports(found, 1, 0, "tiered direct BOC");
    check_found_sample(found, satellite, "tiered direct BOC");
    check_changes(found, satellite, "tiered direct BOC");
  end
  found = job_context(index);
  check_reports(found, 1, 0, "tiered side-band");
  check_found_sample(found, satellite, "tiered side-band");
  check_changes(found, satellite, "tiered side-band");
  pa_tb_log::check(scoreboard.cells_checked == (BOC_DIRECT_EN ? 2 : 1) * NUM_HYP * NUM_BINS,
                   $sformatf("%0d cells compared with the model", scoreboard.cells_checked));
  check_idle_status("after the tiered jobs");
endtask

// ----------------------------------------------------------------------------
// boc_side_peaks
// ----------------------------------------------------------------------------
// Direct BOC(1,1) of a 4,092-chip code at 1.023 Mcps. The subcarrier puts
// side peaks half a chip, three hypotheses, either side of the main peak,
// which an exclusion zone of X = 3 keeps out of the report.
task automatic test_boc_side_peaks();
  pa_tb_code             code;
  pa_tb_job              job;
  pa_tb_satellite        satellite;
  int                    one_tap    [] = new[1];
  bit                    accepted;
  int                    error_code;
  bit             [31:0] status;
  longint                idle_cycle;
  longint                deadline;
  longint                first_index;
  longint                word;
  pa_tb_job_context      found;
  setup(3_800_000);
  code = pa_tb_code::random(E1_CODE_LEN, rng);
  host.load_code(0, code);
  one_tap[0] = 8;
  host.load_taps(0, 1, one_tap);

  // No pre-sum and one tap keep the chip edges sharp, so that the side peaks
  // stay half a chip from the main peak
  job            = e1_direct_job("E1 side peaks", 8'hB1, 10, 2, 0);
  job.tap_bank   = 1;
  job.out_shift  = 6;
  job.dump_shift = 5;
  job.mag_shift  = 4;
  job.start_chip = 1500;
  if (!BOC_DIRECT_EN) begin
    host.submit(job, accepted, error_code);
    pa_tb_log::check(!accepted && error_code == ERR_ABSENT, $sformatf(
                     "direct-BOC job in the minimal build: accepted %0d code %0d", accepted,
                     error_code));
    return;
  end
  host.submit_ok(job);

  // The side peaks land on whole hypotheses only when the main peak does, so
  // the satellite is placed from the job's first strobe as STATUS.RUNNING
  // shows it, to within one strobe, rather than from a predicted start. The
  // few samples drawn before then carry no satellite.
  idle_cycle = cycle;
  deadline   = cycle + 5000;
  do begin
    read_status(status);
    if (!status[8]) idle_cycle = cycle;
  end while (!status[8] && cycle < deadline);
  pa_tb_log::check(status[8], "side-peak job did not start");
  first_index = streams[0].size();
  while (first_index > 0 && streams[0].edge_cycle[first_index-1] >= idle_cycle) first_index--;
  word = job.code_word(0);
  satellite = place_e1(job, code, 512.5, 60.0,
                       first_index + ((longint'(1) << 31) + word - 1) / word - 1);
  wait_idle(3_600_000);

  found = job_context(0);
  check_reports(found, 1, 0, "side peaks");
  check_found_sample(found, satellite, "side peaks");
  pa_tb_log::check(scoreboard.cells_checked == NUM_HYP * NUM_BINS, $sformatf(
                   "%0d cells compared with the model", scoreboard.cells_checked));
  if (found != null && found.results.size() > 0) begin
    pa_tb_pass_result result = found.results[0];
    pa_tb_pass_result narrow = new();
    int               main = result.hyp[0];
    int               value  [NUM_HYP];
    real              mean = real'(result.noise) / (NUM_HYP * NUM_BINS);
    for (int h = 0; h < NUM_HYP; h++) begin
      value[h] = 0;
      for (int b = 0; b < NUM_BINS; b++)
      if (result.cells[h*NUM_BINS+b] > value[h]) value[h] = result.cells[h*NUM_BINS+b];
    end
    if (main < 8 || main > NUM_HYP - 9) begin
      pa_tb_log::error($sformatf("main peak at h %0d, too near the window edge", main));
      return;
    end

    // Each side peak is a local maximum well clear of the noise
    for (int side = -3; side <= 3; side += 6) begin
      int h = main + side;
      pa_tb_log::info($sformatf(
                      "side peak at h %0d: %0d against %0d (main), %0d and %0d either side, mean cell %.1f",
                      h,
                      value[h],
                      value[main],
                      value[h-1],
                      value[h+1],
                      mean
                      ));
      pa_tb_log::check(value[h] > value[h-1] && value[h] > value[h+1] && value[h] > 10.0 * mean,
                       $sformatf("no side peak at h %0d", h));
    end

    // The reported peaks keep out of the zone
    for (int p = 1; p < result.npeaks; p++)
    pa_tb_log::check(
        result.hyp[p] > main + 3 || result.hyp[p] < main - 3, $sformatf(
        "peak %0d at h %0d inside the exclusion zone of h %0d", p, result.hyp[p], main));

    // The peak rule with X = 1 on the same cells finds both side peaks next
    // to the main one
    narrow.cells = result.cells;
    pa_tb_math::find_peaks(narrow, 1);
    pa_tb_log::check(
        narrow.npeaks >= 3 && narrow.hyp[0] == main &&
        ((narrow.hyp[1] == main - 3 && narrow.hyp[2] == main + 3) ||
         (narrow.hyp[1] == main + 3 && narrow.hyp[2] == main - 3)),
        $sformatf(
        "with X = 1 the peaks are at h %0d, %0d and %0d, main peak at h %0d",
        narrow.hyp[0],
        narrow.hyp[1],
        narrow.hyp[2],
        main
        ));
  end
endtask
