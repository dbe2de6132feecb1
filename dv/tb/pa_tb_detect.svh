// ============================================================================
// pa_tb_detect.svh : detection trial for the detection and loss targets
// ============================================================================

// ---- Trial settings ----
// verilog_format: off
localparam int  DETECT_CODE_LEN   = 10230;
localparam real DETECT_CN0        = 40.0;
localparam real DETECT_DOPPLER    = 5.0e3;
localparam real DETECT_CARRIER_HZ = 1575.42e6;
localparam int  DETECT_PARTIALS   = 13;
localparam int  DETECT_INTERVALS  = 8;
localparam int  DETECT_START_WAIT = 20000;

// Half-band low-pass, Hamming-windowed sinc with its edge at 10.23 MHz, so
// that the noise outside the resampled band does not alias into it
localparam int DETECT_TAPS[31] = '{
    -1, -1, -1, 0, 2, 5, 5, 0, -10, -18, -18, 0, 35, 78, 113, 127,
    113, 78, 35, 0, -18, -18, -10, 0, 5, 5, 2, 0, -1, -1, -1
};
// verilog_format: on

// ---- Final cells of the trial's pass ----
bit detect_armed;
int detect_rows;
int detect_cells [NUM_HYP*NUM_BINS];

initial begin
  detect_armed = 0;
  detect_rows  = 0;
end

always @(posedge clk) begin
  if (detect_armed && rst_n === 1'b1) begin
    if (dut.cells.desc_valid === 1'b1 && dut.cells.desc.last_int && !dut.cells.desc.rec.aborted)
      detect_rows = 0;
    if (dut.cells.row_valid === 1'b1 && detect_rows < NUM_HYP) begin
      for (int b = 0; b < NUM_BINS; b++)
      detect_cells[detect_rows*NUM_BINS+b] = int'(dut.cells.row_cells[b]);
      detect_rows++;
    end
  end
end

// ---- Helpers ----
// IEEE single bits of a real, rounded to nearest. Values below the normal
// range are written as zero.
function automatic bit [31:0] detect_float_bits(real value);
  bit [63:0] bits = $realtobits(value);
  int        exponent = int'(bits[62:52]) - 1023 + 127;
  bit [24:0] mantissa = {1'b0, 1'b1, bits[51:29]} + bits[28];
  if (mantissa[24]) begin
    mantissa = mantissa >> 1;
    exponent++;
  end
  if (bits[62:0] == 0 || exponent <= 0) return {bits[63], 31'b0};
  if (exponent >= 255) return {bits[63], 8'hFF, 23'b0};
  return {bits[63], exponent[7:0], mantissa[22:0]};
endfunction

// Nearest hypothesis and bin of the satellite for pass 0. Every resampled
// sample sits at the middle of its group less the taps' centroid, the
// hypothesis is the mean alignment over the pass, and the replica sample r
// stands for the chip time from r to r + 1 samples.
task automatic detect_truth(input pa_tb_job job, input int taps[], input longint first_index,
                            input pa_tb_satellite satellite, output int hyp, output int bin,
                            output longint last_index);
  longint        group = longint'(1) << job.presum;
  longint        total = longint'(job.intervals()) * job.interval_length();
  longint        period = longint'(job.code_len) * job.spc();
  bit     [32:0] step;
  bit     [31:0] psi = RESAMPLER_START;
  real           weight = 0.0;
  real           moment = 0.0;
  real           centroid;
  real           sum = 0.0;
  real           alignment;
  real           residual;
  real           partial;
  longint        n = 0;
  longint        m = 0;
  foreach (taps[t]) begin
    weight += taps[t];
    moment += t * taps[t];
  end
  centroid = (weight != 0.0) ? moment / weight : (taps.size() - 1) / 2.0;
  while (n < total) begin
    step = {1'b0, psi} + {1'b0, job.code_word(0)};
    psi  = step[31:0];
    if (step[32]) begin
      real instant = real'(first_index + m * group) + (group - 1) / 2.0 - centroid * group;
      sum += job.spc() * satellite.phase_at(instant) - real'(n);
      n++;
      if (n == total) last_index = first_index + m * group + group - 1;
    end
    m++;
  end
  alignment = sum / real'(total) - 0.5 - real'(job.code_offset(0));
  hyp       = int'(longint'($floor(alignment + 0.5)) % period);
  if (hyp < 0) hyp += int'(period);

  residual = satellite.doppler - job.carrier_frequency(0, 0);
  partial  = real'(job.interval_length()) / (job.npart * job.sample_rate(0));
  bin      = int'($floor(residual * NUM_BINS * partial + 0.5)) % NUM_BINS;
  if (bin < 0) bin += NUM_BINS;
endtask

// ---- Trial ----
// One satellite on port 0. The ADC strobes start only once the job runs, so
// that the job's first input sample is input index 0 and the drawn code
// phase lands where it was meant to.
task automatic test_detect_trial();
  pa_tb_job              job = new("detect");
  pa_tb_code             code;
  pa_tb_satellite        satellite;
  pa_tb_report           report;
  string                 folder;
  int                    taps                [] = new[$size(DETECT_TAPS)];
  int                    target;
  real                   fraction;
  real                   doppler;
  real                   chip_rate;
  real                   start_instant;
  bit             [31:0] status;
  int                    waited = 0;
  longint                first_index;
  longint                last_index;
  int                    truth_hyp;
  int                    truth_bin;
  longint                cell_sum = 0;
  int                    cell_max = 0;
  real                   mean;
  int                    handle;
  longint                samples;
  real                   ratio_db;

  if (!$value$plusargs("TRIAL_DIR=%s", folder)) begin
    pa_tb_log::error("detect_trial needs +TRIAL_DIR");
    return;
  end
  foreach (taps[t]) taps[t] = DETECT_TAPS[t];

  // Reset with the ADC quiet
  adc_enable = 0;
  rst_n      = 1'b0;
  repeat (16) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(posedge clk);

  // Job
  code = pa_tb_code::random(DETECT_CODE_LEN, rng);
  job.tag = int'(seed % 256);
  job.mode = MODE_BPSK10;
  job.code_len = DETECT_CODE_LEN;
  job.start_chip = rng.range(0, DETECT_CODE_LEN - 1);
  job.npart = DETECT_PARTIALS;
  job.k_m1 = DETECT_INTERVALS - 1;
  job.rate = 32'h4000_0000;
  job.carr_start = 0;
  job.out_shift = 11;
  job.dump_shift = 3;
  job.mag_shift = 4;
  job.excl = 3;
  job.ntaps_m1 = taps.size() - 1;

  // Satellite, drawn so that the truth falls on hypothesis target
  target = rng.range(0, NUM_HYP - 1);
  fraction = rng.uniform() - 0.5;
  doppler = DETECT_DOPPLER * (2.0 * rng.uniform() - 1.0);
  chip_rate = 10.23e6 * (1.0 + doppler / DETECT_CARRIER_HZ);
  satellite = new(0, code, chip_rate, 0.0, doppler, DETECT_CN0);
  start_instant = real'(-pa_tb_math::job_first_index(job, 0)) - (taps.size() - 1) / 2.0;
  satellite.chip_phase = (real'(target) + fraction + 0.5 + real'(job.code_offset(0))) / job.spc() -
      chip_rate * start_instant / ADC_RATE;
  plant.add_satellite(satellite);
  plant.keep_analog = 1;

  host.load_code(0, code);
  host.load_taps(0, 0, taps);
  host.submit_ok(job);

  // Start of the job, then the ADC
  do begin
    host.read_ok(REG_STATUS, status);
    waited++;
  end while (!status[8] && waited < DETECT_START_WAIT);
  if (!status[8]) pa_tb_log::info("job not running before the first strobe, truth follows START");
  cycle_limit = cycle + 64'd6_000_000;
  adc_restart = 1;
  adc_enable = 1;
  detect_armed = 1;
  host.reader_on = 1;

  // Report
  while (scoreboard.reports == 0) @(posedge clk);
  report = scoreboard.all_reports[0];
  host.stop_reader();
  adc_enable   = 0;
  detect_armed = 0;
  if (report.aborted || report.npeaks == 0) begin
    pa_tb_log::error($sformatf("detect_trial report without peaks: %s", report.describe()));
    return;
  end

  // Truth and cells
  first_index = pa_tb_math::job_first_index(job, report.start);
  detect_truth(job, taps, first_index, satellite, truth_hyp, truth_bin, last_index);
  // A truth off the pass means the job did not start where it was drawn
  begin
    int period = job.code_len * job.spc();
    int signed_hyp = (truth_hyp > period / 2) ? truth_hyp - period : truth_hyp;
    if (signed_hyp < -1 || signed_hyp > NUM_HYP)
      pa_tb_log::error($sformatf("detect_trial truth h %0d is outside the pass", truth_hyp));
  end
  if (detect_rows != NUM_HYP) begin
    pa_tb_log::error($sformatf("detect_trial captured %0d cell rows", detect_rows));
    return;
  end
  foreach (detect_cells[c]) begin
    cell_sum += detect_cells[c];
    if (detect_cells[c] > cell_max) cell_max = detect_cells[c];
  end
  pa_tb_log::check(cell_sum == report.noise, $sformatf(
                   "captured cells sum to %0d, NOISE %0d", cell_sum, report.noise));
  pa_tb_log::check(cell_max == report.value[0], $sformatf(
                   "largest captured cell %0d, peak value %0d", cell_max, report.value[0]));
  if (plant.analog_i[0].size() <= last_index) begin
    samples = plant.analog_i[0].size();
    pa_tb_log::error($sformatf("detect_trial drew %0d samples, too few", samples));
    return;
  end
  mean   = real'(report.noise) / (NUM_HYP * NUM_BINS);

  // Trial folder
  handle = $fopen({folder, "/trial.txt"}, "w");
  if (handle == 0) begin
    pa_tb_log::error($sformatf("cannot open %s/trial.txt", folder));
    return;
  end
  $fwrite(handle, "seed %0d\n", seed);
  $fwrite(handle, "job.TAG %0d\njob.PORT %0d\njob.MODE %0d\njob.CODE_BUF %0d\n", job.tag, job.port,
          job.mode, job.code_buf);
  $fwrite(handle, "job.PERIODS %0d\njob.NPART %0d\njob.K %0d\njob.TAP_BANK %0d\n", job.periods_m1,
          job.npart, job.k_m1, job.tap_bank);
  $fwrite(handle, "job.PRESUM %0d\njob.OUT_SHIFT %0d\njob.DUMP_SHIFT %0d\njob.MAG_SHIFT %0d\n",
          job.presum, job.out_shift, job.dump_shift, job.mag_shift);
  $fwrite(handle, "job.EXCL %0d\njob.CODE_LEN %0d\njob.START_CHIP %0d\njob.START_SAMPLE %0d\n",
          job.excl, job.code_len, job.start_chip, job.start_sample);
  $fwrite(handle, "job.CODE_STEPS %0d\njob.DOPP_STEPS %0d\njob.SEC_CODE %0d\njob.SEC_LEN %0d\n",
          job.code_steps_m1, job.dopp_steps_m1, job.sec_code, job.sec_len_m1);
  $fwrite(handle, "job.SEC_START %0d\njob.CARR_START %0d\njob.CARR_STEP %0d\njob.RATE %0d\n",
          job.sec_start, job.carr_start, job.carr_step, job.rate);
  $fwrite(handle, "job.CDOPP_START %0d\njob.CDOPP_STEP %0d\njob.LOBE %0d\n", job.cdopp_start,
          job.cdopp_step, job.lobe);
  $fwrite(handle, "taps %0d", taps.size());
  foreach (taps[t]) $fwrite(handle, " %0d", taps[t]);
  $fwrite(handle, "\ncode %0d ", code.length());
  for (int w = (code.length() + 31) / 32 - 1; w >= 0; w--)
    $fwrite(handle, "%08h", code.buffer_word(w));
  $fwrite(handle, "\ntruth.chip_phase %.17g\ntruth.chip_rate %.17g\ntruth.doppler %.17g\n",
          satellite.chip_phase, satellite.chip_rate, satellite.doppler);
  $fwrite(handle, "truth.first_index %0d\ntruth.hyp %0d\ntruth.bin %0d\n", first_index, truth_hyp,
          truth_bin);
  $fwrite(handle, "dut.start %0d\ndut.flags %0d %0d %0d %0d\ndut.npeaks %0d\n", report.start,
          report.overrun, report.acc_sat, report.dump_clip, report.nc_sat, report.npeaks);
  for (int p = 0; p < NUM_PEAKS; p++)
    $fwrite(handle, "dut.peak%0d %0d %0d %0d\n", p, report.value[p], report.hyp[p], report.bin[p]);
  $fwrite(handle, "dut.noise %0d\ndut.mean %.17g\ndut.ratio %.17g\n", report.noise, mean,
          real'(report.value[0]) / mean);
  $fwrite(handle, "samples.first %0d\nsamples.count %0d\n", first_index,
          last_index - first_index + 1);
  $fclose(handle);

  handle = $fopen({folder, "/samples.f32"}, "wb");
  for (longint k = first_index; k <= last_index; k++) begin
    $fwrite(handle, "%u", detect_float_bits(plant.analog_i[0][k]));
    $fwrite(handle, "%u", detect_float_bits(plant.analog_q[0][k]));
  end
  $fclose(handle);

  handle = $fopen({folder, "/cells.u16"}, "wb");
  for (int c = 0; c < NUM_HYP * NUM_BINS; c += 2) begin
    bit [31:0] pair = {detect_cells[c+1][15:0], detect_cells[c][15:0]};
    $fwrite(handle, "%u", pair);
  end
  $fclose(handle);

  pa_tb_log::info($sformatf("detect_trial drawn h %0d, Doppler %.1f Hz", target, doppler));
  ratio_db = 10.0 * $log10(real'(report.value[0]) / mean);
  pa_tb_log::info($sformatf(
                  "detect_trial truth h %0d bin %0d, peak h %0d bin %0d, %.2f dB",
                  truth_hyp,
                  truth_bin,
                  report.hyp[0],
                  report.bin[0],
                  ratio_db
                  ));
endtask
