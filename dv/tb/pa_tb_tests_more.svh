// ============================================================================
// pa_tb_tests_more.svh : mixed-mode, grid, collision, overrun and reset tests
// ============================================================================

// ----------------------------------------------------------------------------
// Filters and placement
// ----------------------------------------------------------------------------
localparam real WIPED_SIGMA = 19.8;
localparam real OUTPUT_SIGMA = 2.5;

// Hamming-windowed low-pass of `count` taps with its cutoff in cycles per
// pre-summed sample, scaled to a largest tap of `peak`
function automatic void lowpass_taps(input int count, input real cutoff, input int peak,
                                     output int taps[]);
  real shape[] = new[count];
  real largest = 0.0;
  real pi = 3.14159265358979323846;
  taps = new[count];
  for (int t = 0; t < count; t++) begin
    real x = real'(t) - real'(count - 1) / 2.0;
    real sinc = (x == 0.0) ? 2.0 * cutoff : $sin(2.0 * pi * cutoff * x) / (pi * x);
    real window = 0.54 - 0.46 * $cos(2.0 * pi * real'(t) / real'(count - 1));
    shape[t] = sinc * window;
    if (shape[t] > largest) largest = shape[t];
  end
  foreach (taps[t]) taps[t] = int'($floor(shape[t] / largest * peak + 0.5));
endfunction

// Output shift that leaves about 2.5 LSB of noise at the resampler output
function automatic int fit_shift(int taps[], int presum);
  real norm = 0.0;
  real sigma;
  int  shift;
  foreach (taps[t]) norm += real'(taps[t]) * taps[t];
  sigma = WIPED_SIGMA * $sqrt(real'(1 << presum) * norm);
  shift = int'($floor($ln(sigma / OUTPUT_SIGMA) / $ln(2.0) + 0.5));
  if (shift < 0) shift = 0;
  if (shift > OUT_SHIFT_MAX) shift = OUT_SHIFT_MAX;
  return shift;
endfunction

// Input samples that a job takes from its first sample to the start of pass
// `pass`, with no waiting
function automatic real input_span(pa_tb_job job, int pass);
  real span = 0.0;
  for (int p = 0; p < pass; p++)
  span += real'(job.intervals()) * job.interval_length() * 4294967296.0 / real'(job.code_word(
      p
  )) * real'(1 << job.presum);
  return span;
endfunction

function automatic pa_tb_job ca_job(string name, int tag, int code_buf, int presum, int npart,
                                    int intervals);
  pa_tb_job job = new_job(name, tag, code_buf, 1023, npart, intervals);
  job.mode   = MODE_BPSK1;
  job.presum = presum;
  job.rate   = 32'(longint'($floor(4294967296.0 / 40.0 * real'(1 << presum) + 0.5)));
  return job;
endfunction

// Report of pass `pass` of the n-th job since reset
function automatic pa_tb_report report_of(int index, int pass);
  pa_tb_job_context found = job_context(index);
  if (found == null) return null;
  foreach (found.reports[r]) if (found.reports[r].pass == pass) return found.reports[r];
  return null;
endfunction

task automatic wait_reports(input int count, input longint limit);
  longint deadline = cycle + limit;
  while (scoreboard.reports < count) begin
    if (cycle > deadline) begin
      pa_tb_log::error($sformatf("only %0d of %0d reports after %0d cycles", scoreboard.reports,
                                 count, limit));
      return;
    end
    @(negedge clk);
  end
endtask

// Reads back a tap or NTAPS register and checks it against the shadow
task automatic check_bank_word(input int port, input bit [ADDR_W-1:0] offset, input string what);
  bit [31:0] value;
  bit [31:0] expected = '0;
  int        bank = (offset == PORT_BANK1_NTAPS || offset >= PORT_BANK1_TAPS) ? 1 : 0;
  host.read_ok(REG_PORT_BASE + port * PORT_STRIDE + offset, value);
  if (offset == PORT_BANK0_NTAPS || offset == PORT_BANK1_NTAPS) begin
    expected[4:0] = host.ntaps_shadow[port][bank];
    value         = value & 32'h1F;
  end else begin
    int w = (offset - (bank ? PORT_BANK1_TAPS : PORT_BANK0_TAPS)) / 4;
    for (int b = 0; b < 4; b++) expected[8*b+:8] = host.tap_shadow[port][bank][4*w+b];
  end
  pa_tb_log::check(value == expected, $sformatf(
                   "%s: port %0d register %h reads %h, expected %h", what, port, offset, value,
                   expected));
endtask

// ----------------------------------------------------------------------------
// ca_then_boc
// ----------------------------------------------------------------------------
// A GPS C/A job with pre-sum 8 and a narrow bank, then an E1-like direct-BOC
// job on the other bank of the same port.
task automatic test_ca_then_boc();
  pa_tb_code             ca_code;
  pa_tb_code             boc_code;
  pa_tb_job              ca;
  pa_tb_job              boc;
  pa_tb_satellite        ca_satellite;
  pa_tb_satellite        boc_satellite;
  int                    narrow      [];
  int                    prn;
  longint                start_ca;
  longint                start_boc;
  bit                    accepted;
  int                    error_code;
  bit             [31:0] status;
  longint                deadline;
  setup(2_600_000);
  prn      = rng.range(1, 32);
  ca_code  = pa_tb_code::gps_ca(prn);
  boc_code = pa_tb_code::random(4092, rng);
  host.load_code(0, ca_code);
  host.load_code(1, boc_code);

  // About 1 MHz of the 10.23 Msps pre-summed rate
  lowpass_taps(16, 1.0e6 / 10.23e6, 60, narrow);
  host.load_taps(0, 0, narrow);

  ca                = ca_job("C/A", 8'h31, 0, 3, 10, 1);
  ca.out_shift      = fit_shift(narrow, 3);
  ca.excl           = 2;
  boc               = new_job("E1 direct BOC", 8'h32, 1, 4092, 14, 1);
  boc.mode          = MODE_BOC_DIR;
  boc.rate          = 32'h1333_3333;
  boc.start_sample  = 4;
  boc.excl          = 3;
  use_bank(boc, 1);
  start_ca          = predict_start(ca);
  ca_satellite      = place(ca, ca_code, 330.0, 1.0 * bin_width(ca), 47.0, start_ca);
  start_boc         = start_ca + longint'(input_span(ca, 1)) + 8 + 1;
  boc_satellite     = place(boc, boc_code, 610.0, 2.0 * bin_width(boc), 46.0, start_boc);
  host.submit_ok(ca);
  host.submit(boc, accepted, error_code);
  if (BOC_DIRECT_EN) pa_tb_log::check(accepted, $sformatf("direct-BOC job refused with %0d",
                                                         error_code));
  else
    pa_tb_log::check(!accepted && error_code == ERR_ABSENT, $sformatf(
                     "direct-BOC job in the minimal build: accepted %0d code %0d", accepted,
                     error_code));
  wait_running(5000);

  // Banks of the running and the queued job are refused and unchanged
  host.expect_refusal(1, REG_PORT_BASE + PORT_BANK0_TAPS + 4, 32'h7F7F_7F7F, ERR_BANK_BUSY,
                      "tap write to the running C/A job's bank");
  check_bank_word(0, PORT_BANK0_TAPS + 4, "bank 0 after the refused write");
  host.expect_refusal(1, REG_PORT_BASE + PORT_BANK0_NTAPS, 32'd3, ERR_BANK_BUSY,
                      "NTAPS write to the running C/A job's bank");
  check_bank_word(0, PORT_BANK0_NTAPS, "bank 0 NTAPS after the refused write");
  if (BOC_DIRECT_EN) begin
    host.expect_refusal(1, REG_PORT_BASE + PORT_BANK1_TAPS, 32'h0101_0101, ERR_BANK_BUSY,
                        "tap write to the queued BOC job's bank");
    check_bank_word(0, PORT_BANK1_TAPS, "bank 1 after the refused write");
  end else begin
    host.write_ok(REG_PORT_BASE + PORT_BANK1_TAPS + 28, 32'h0);
  end
  if (PORT1_EN) host.write_ok(REG_PORT_BASE + PORT_STRIDE + PORT_BANK0_TAPS, 32'h0102_0304);

  // Once the BOC job runs, the C/A bank is free and its own is not
  if (BOC_DIRECT_EN) begin
    deadline = cycle + 700_000;
    do begin
      wait_cycles(2000);
      read_status(status);
    end while (!(status[8] && status[11:9] == 1) && cycle < deadline);
    pa_tb_log::check(status[8] && status[11:9] == 1, $sformatf(
                     "the BOC job is not running: STATUS %h", status));
    host.write_ok(REG_PORT_BASE + PORT_BANK0_TAPS + 4, host.tap_word(0, 0, 1));
    host.expect_refusal(1, REG_PORT_BASE + PORT_BANK1_NTAPS, 32'd0, ERR_BANK_BUSY,
                        "NTAPS write to the running BOC job's bank");
    check_bank_word(0, PORT_BANK1_NTAPS, "bank 1 NTAPS after the refused write");
  end
  wait_idle(2_400_000);

  check_reports(job_context(0), 1, 0, "C/A job");
  check_found(job_context(0), 0, ca_satellite, $sformatf("C/A PRN %0d", prn));
  if (BOC_DIRECT_EN) begin
    check_reports(job_context(1), 1, 0, "direct-BOC job");
    check_found(job_context(1), 0, boc_satellite, "direct-BOC job");
  end
  check_idle_status("after both jobs");
endtask

// ----------------------------------------------------------------------------
// boc_saturation
// ----------------------------------------------------------------------------
// Four code periods per interval at P = 8 give partials of 12,276 samples,
// long enough for a strong satellite to drive the filter sums to their limit.
task automatic test_boc_saturation();
  pa_tb_code        code;
  pa_tb_job         job;
  pa_tb_satellite   satellite;
  pa_tb_job_context found;
  bit               accepted;
  int               error_code;
  int               one_tap   [] = new[1];
  setup(2_600_000);
  one_tap[0] = 8;

  job            = new_job("E1 four periods", 8'h61, 0, 4092, 8, 1);
  job.mode       = MODE_BOC_DIR;
  job.periods_m1 = 3;
  job.out_shift  = 6;
  job.dump_shift = 9;
  job.mag_shift  = 8;
  job.excl       = 3;
  if (!BOC_DIRECT_EN) begin
    host.submit(job, accepted, error_code);
    pa_tb_log::check(!accepted && error_code == ERR_ABSENT, $sformatf(
                     "direct-BOC job in the minimal build: accepted %0d code %0d", accepted,
                     error_code));

    // Four periods of a 10,230-chip code in BPSK(1) mode saturate the same way
    code           = pa_tb_code::random(10230, rng);
    job            = new_job("BPSK(1) four periods", 8'h62, 0, 10230, 8, 1);
    job.mode       = MODE_BPSK1;
    job.periods_m1 = 3;
    job.out_shift  = 6;
    job.dump_shift = 9;
    job.mag_shift  = 8;
    job.excl       = 3;
    job.tap_bank   = 1;
    host.load_taps(0, 1, one_tap);
  end else begin
    code = pa_tb_code::random(4092, rng);
    host.load_taps(0, 0, one_tap);
  end
  host.load_code(0, code);

  satellite = place(job, code, 450.0, 0.0, 83.0, predict_start(job));
  host.submit_ok(job);
  wait_idle(2_500_000);

  found = job_context(0);
  check_reports(found, 1, 0, "four-period job");
  check_found(found, 0, satellite, "four-period job");
  if (found != null && found.results.size() > 0) begin
    pa_tb_log::check(found.results[0].acc_sat, "the model sets no ACC_SAT for the strong satellite");
    pa_tb_log::check(found.reports[0].acc_sat, "ACC_SAT is not set in the report");
  end
endtask

// ----------------------------------------------------------------------------
// presum_ca
// ----------------------------------------------------------------------------
// Two GPS C/A satellites, each searched by its own job with pre-sum 4 or 2
// and a multi-tap bank.
task automatic test_presum_ca();
  pa_tb_code      code_a;
  pa_tb_code      code_b;
  pa_tb_job       job_a;
  pa_tb_job       job_b;
  pa_tb_satellite satellite_a;
  pa_tb_satellite satellite_b;
  int             taps_a     [];
  int             taps_b     [];
  int             prn_a;
  int             prn_b;
  longint         start_a;
  longint         start_b;
  setup(1_600_000);
  prn_a = rng.range(1, 32);
  prn_b = rng.range(1, 31);
  if (prn_b >= prn_a) prn_b++;
  code_a = pa_tb_code::gps_ca(prn_a);
  code_b = pa_tb_code::gps_ca(prn_b);
  host.load_code(0, code_a);
  host.load_code(1, code_b);
  lowpass_taps(12, 1.2e6 / 20.46e6, 64, taps_a);
  lowpass_taps(24, 1.2e6 / 40.92e6, 48, taps_b);
  host.load_taps(0, 0, taps_a);
  host.load_taps(0, 1, taps_b);

  job_a                 = ca_job("C/A pre-sum 4", 8'h71, 0, 2, 11, 1);
  job_a.out_shift       = fit_shift(taps_a, 2);
  job_b                 = ca_job("C/A pre-sum 2", 8'h72, 1, 1, 12, 2);
  job_b.tap_bank        = 1;
  job_b.out_shift       = fit_shift(taps_b, 1);
  job_b.start_chip      = 600;
  job_b.start_sample    = 1;
  job_b.carr_start      = 32'h0063_F000;
  start_a               = predict_start(job_a);
  start_b               = start_a + longint'(input_span(job_a, 1)) + 8 + 1;
  satellite_a           = place(job_a, code_a, 140.0, 1.0 * bin_width(job_a), 47.0, start_a);
  satellite_b           = place(job_b, code_b, 820.0, -2.0 * bin_width(job_b), 46.0, start_b);
  host.submit_ok(job_a);
  host.submit_ok(job_b);
  wait_idle(1_500_000);

  check_reports(job_context(0), 1, 0, "pre-sum 4");
  check_reports(job_context(1), 1, 0, "pre-sum 2");
  check_found(job_context(0), 0, satellite_a, $sformatf("PRN %0d, pre-sum 4", prn_a));
  check_found(job_context(1), 0, satellite_b, $sformatf("PRN %0d, pre-sum 2", prn_b));
endtask

// ----------------------------------------------------------------------------
// grid_steps
// ----------------------------------------------------------------------------
// Two code steps inside two Doppler steps, with carrier and code Doppler
// steps. One satellite sits in pass 1 (code step 1, Doppler step 0) and one
// in pass 2 (code step 0, Doppler step 1). An 8,184-chip code keeps every
// partial at P = 15 above 17,000 cycles.
task automatic test_grid_steps();
  pa_tb_code        code;
  pa_tb_job         job;
  pa_tb_satellite   satellite_1;
  pa_tb_satellite   satellite_2;
  pa_tb_job_context found;
  longint           start;
  setup(1_600_000);
  code = pa_tb_code::random(8184, rng);
  host.load_code(0, code);

  job               = new_job("grid", 8'h81, 0, 8184, 15, 1);
  job.code_steps_m1 = 1;
  job.dopp_steps_m1 = 1;
  job.start_chip    = 1500;
  job.start_sample  = 1;
  job.carr_step     = 32'h0009_6000;
  job.cdopp_start   = -32'sd2500;
  job.cdopp_step    = 32'd1800;
  job.excl          = 1;
  start             = predict_start(job);
  satellite_1 = place(job, code, 210.0, 3.0 * bin_width(job, 1), 49.0,
                      start + longint'(input_span(job, 1)), 1);
  satellite_2 = place(job, code, 790.0, -2.0 * bin_width(job, 2), 49.0,
                      start + longint'(input_span(job, 2)), 2);
  host.submit_ok(job);
  wait_idle(1_500_000);

  found = job_context(0);
  check_reports(found, 4, 0, "grid job");
  if (found != null && found.results.size() == 4) begin
    for (int p = 0; p < 4; p++) begin
      pa_tb_log::check(found.results[p].pass == p && found.results[p].first_sample ==
                       longint'(p) * job.interval_length(), $sformatf(
                       "pass %0d replayed as pass %0d from n = %0d", p, found.results[p].pass,
                       found.results[p].first_sample));
    end
  end
  check_found(found, 1, satellite_1, "code step 1, Doppler step 0");
  check_found(found, 2, satellite_2, "code step 0, Doppler step 1");
endtask

// ----------------------------------------------------------------------------
// sparse_peaks
// ----------------------------------------------------------------------------
// Large shifts round the noise cells to zero, so the peak count follows the
// satellites in each pass: none, one and two.
task automatic test_sparse_peaks();
  pa_tb_code        code;
  pa_tb_job         job;
  pa_tb_job_context found;
  longint           start;
  setup(800_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);

  job               = new_job("sparse", 8'h91, 0, 4092, 8, 1);
  job.code_steps_m1 = 2;
  job.excl          = 15;
  job.dump_shift    = 5;
  job.mag_shift     = 15;
  start             = predict_start(job);
  void'(place(job, code, 400.0, 1.0 * bin_width(job), 64.0, start + longint'(input_span(job, 1)),
              1));
  void'(place(job, code, 300.0, -1.0 * bin_width(job), 64.0, start + longint'(input_span(job, 2)),
              2));
  void'(place(job, code, 800.0, 2.0 * bin_width(job), 64.0, start + longint'(input_span(job, 2)),
              2));
  host.submit_ok(job);
  wait_idle(700_000);

  found = job_context(0);
  check_reports(found, 3, 0, "sparse job");
  for (int p = 0; p < 3; p++) begin
    pa_tb_report report = report_of(0, p);
    if (report != null)
      pa_tb_log::check(report.npeaks == p + 1, $sformatf(
                       "pass %0d has %0d peaks, expected %0d", p, report.npeaks, p + 1));
  end
endtask

// ----------------------------------------------------------------------------
// overrun_short
// ----------------------------------------------------------------------------
// Intervals of a 1,023-chip code at the BPSK(10) rate last 40,920 cycles, and
// a partial about 5,100, well inside the FFT's read of an interval.
task automatic test_overrun_short();
  pa_tb_code        code_short;
  pa_tb_code        code_long;
  pa_tb_job         job_a;
  pa_tb_job         job_b;
  pa_tb_job         job_c;
  pa_tb_satellite   satellite;
  pa_tb_job_context found;
  pa_tb_report      report;
  bit               accepted;
  bit        [31:0] status;
  longint           deadline;
  int               clean = 0;
  setup(1_500_000);
  code_short = pa_tb_code::random(1023, rng);
  code_long  = pa_tb_code::random(4092, rng);
  host.load_code(0, code_short);
  host.load_code(1, code_long);

  // Side-band job of K = 5, aborted in pass 2
  job_a               = new_job("short side-band", 8'hA1, 0, 1023, 8, 5);
  job_a.mode          = MODE_BOC_SIDE;
  job_a.lobe          = 32'h2000_0000;
  job_a.code_steps_m1 = 3;
  use_bank(job_a, 1);

  // K = 1 passes back to back, then a job of normal length
  job_b               = new_job("short passes", 8'hA2, 0, 1023, 8, 1);
  job_b.code_steps_m1 = 5;
  job_c               = new_job("normal", 8'hA3, 1, 4092, 8, 1);
  host.submit_ok(job_a);
  host.submit_ok(job_b);

  deadline = cycle + 1_000_000;
  do begin
    wait_cycles(1000);
    read_status(status);
  end while (!(status[8] && status[11:9] == 0 && scoreboard.reports >= 2) && cycle < deadline);
  wait_cycles(2 * 40_920 + 1000);
  host.abort(0, 0, accepted);
  pa_tb_log::check(accepted, "ABORT of the side-band job refused");
  satellite = place(job_c, code_long, 345.0, 1.0 * bin_width(job_c), 50.0,
                    predict_start(job_c, START_LEAD + 30 + longint'(input_span(job_b, 6))));
  host.submit_ok(job_c);
  wait_idle(1_200_000);

  found = job_context(0);
  check_reports(found, 2, 1, "aborted short job");
  report = report_of(0, 0);
  if (report != null)
    pa_tb_log::check(report.overrun, "pass 0 of the K = 5 job is not overrun");
  found = job_context(1);
  check_reports(found, 6, 0, "short passes");
  if (found != null) foreach (found.reports[r]) clean += !found.reports[r].overrun;
  check_reports(job_context(2), 1, 0, "normal job");
  check_found(job_context(2), 0, satellite, "normal job");
  pa_tb_log::info($sformatf("%0d overrun reports, %0d of 6 short passes checked cell by cell",
                            scoreboard.overruns, clean));
  pa_tb_log::check(scoreboard.overruns > 0, "no report was overrun");
endtask

// ----------------------------------------------------------------------------
// reset_each_build
// ----------------------------------------------------------------------------
// Reset with a job running and one queued, at a partial dump, during an FFT
// and during the peak search. Each reset is followed by an access and a strobe
// in its first cycle and by a job checked against the model.
task automatic release_reset_write(input bit [ADDR_W-1:0] address, input bit [31:0] data,
                                   output longint first_cycle);
  bit error;
  @(posedge clk);
  adc_restart = 1;
  fork
    begin
      @(negedge clk);
      rst_n       = 1'b1;
      first_cycle = cycle;
    end
    begin
      host.write(address, data, error);
      if (error) pa_tb_log::error($sformatf("write of %h in the first cycle refused", address));
    end
  join
endtask

task automatic test_reset_each_build();
  string timing_name[3] = '{"a partial dump", "an FFT", "the peak search"};
  pa_tb_code             code_a;
  pa_tb_code             code_b;
  setup(2_000_000);
  code_a = pa_tb_code::random(4092, rng);
  code_b = pa_tb_code::random(4092, rng);
  host.load_code(0, code_a);
  host.load_code(1, code_b);

  for (int timing = 0; timing < 3; timing++) begin
    pa_tb_job              traffic;
    pa_tb_job              queued;
    pa_tb_job              checked;
    pa_tb_satellite        satellite;
    bit             [31:0] value;
    longint                first_cycle;
    longint                deadline;
    int                    rows = 0;

    traffic               = new_job("traffic", 8'hB0 + timing, 0, 4092, 8, 2);
    traffic.code_steps_m1 = 1;
    queued                = new_job("queued", 8'hB8 + timing, 1, 4092, 8, 1);
    host.submit_ok(traffic);
    host.submit_ok(queued);
    wait_running(5000);

    // Wait for the event under which the reset falls
    deadline = cycle + 400_000;
    case (timing)
      0: while (dut.dump.row_valid !== 1'b1 && cycle < deadline) @(negedge clk);
      1: begin
        while (dut.spectrum.point_valid !== 1'b1 && cycle < deadline) @(negedge clk);
        wait_cycles(6000);
        pa_tb_log::check(dut.spectrum.point_valid === 1'b1, "the FFT is not reading at the reset");
      end
      default: begin
        while (rows < 300 && cycle < deadline) begin
          @(negedge clk);
          if (dut.cells.row_valid === 1'b1) rows++;
        end
      end
    endcase
    pa_tb_log::check(cycle < deadline, $sformatf("no %s to reset under", timing_name[timing]));
    pa_tb_log::info($sformatf("cycle %0d reset during %s", cycle, timing_name[timing]));
    host.stop_reader();
    assert_reset(5);

    // An access and a strobe in the first cycle
    if (timing == 1) begin
      release_reset_write(REG_IRQ_ENABLE, 32'h5, first_cycle);
      after_reset();
      host.read_ok(REG_IRQ_ENABLE, value);
      pa_tb_log::check(value[2:0] == 3'h5, $sformatf(
                       "IRQ_ENABLE reads %h after a write in the first cycle", value));
      host.write_ok(REG_IRQ_ENABLE, 32'h0);
    end else begin
      release_reset(1, timing == 0 ? REG_STATUS : REG_ID, value, first_cycle);
      after_reset();
      if (timing == 0)
        pa_tb_log::check(value == 0, $sformatf("STATUS reads %h in the first cycle", value));
      else
        pa_tb_log::check(value[31:16] == 16'h5041, $sformatf("ID reads %h in the first cycle",
                                                             value));
    end
    pa_tb_log::check(streams[0].size() > 0 && streams[0].edge_cycle[0] == first_cycle,
                     "the port 0 strobe in the first cycle after reset was not index 0");
    if (PORT1_EN)
      pa_tb_log::check(streams[1].size() > 0 && streams[1].edge_cycle[0] == first_cycle + 2,
                       "the first port 1 strobe after reset was not index 0");
    host.read_ok(REG_RESULT, value);
    pa_tb_log::check(value == 0, $sformatf("RESULT0 reads %h after the reset", value));
    check_idle_status($sformatf("after the reset during %s", timing_name[timing]));

    // A full job from the reset state
    host.reader_on = 1;
    load_default_taps();
    checked = new_job("after reset", 8'hC0 + timing, timing % 2, 4092, 8, 1);
    satellite = place(checked, timing % 2 ? code_b : code_a, 150.0 + 300.0 * timing,
                      -1.0 * bin_width(checked), 51.0, predict_start(checked));
    host.submit_ok(checked);
    wait_idle(300_000);
    check_reports(job_context(0), 1, 0, $sformatf("job after the reset during %s",
                                                  timing_name[timing]));
    check_found(job_context(0), 0, satellite, $sformatf("job after the reset during %s",
                                                        timing_name[timing]));
    plant.satellites.delete();
  end
endtask

// ----------------------------------------------------------------------------
// collisions
// ----------------------------------------------------------------------------
// Each same-cycle rule is provoked by sweeping a write over the cycles around
// its event. Job starts and result FIFO writes are timed from the top's unit
// interfaces, selections from the recorded strobes. Every trial's outcome is
// checked, the outcomes must change once along the sweep, and the change must
// lie where the specification puts it.
class pa_tb_sweep;
  string name;
  int    offsets[$];
  bit    after  [$];

  function new(string name);
    this.name = name;
  endfunction

  function void add(int offset, bit is_after);
    offsets.push_back(offset);
    after.push_back(is_after);
    pa_tb_log::info($sformatf("%s: offset %0d gives the %s outcome", name, offset,
                              is_after ? "later" : "earlier"));
  endfunction

  // First offset with the later outcome must be `expected`
  function void judge(int expected);
    judge_range(expected, expected);
  endfunction

  // First offset with the later outcome, which must lie in [low, high]
  function int judge_range(int low, int high);
    int last_before = -1000;
    int first_after = 1000;
    foreach (offsets[t]) begin
      if (after[t] && offsets[t] < first_after) first_after = offsets[t];
      if (!after[t] && offsets[t] > last_before) last_before = offsets[t];
    end
    pa_tb_log::check(last_before > -1000 && first_after < 1000, $sformatf(
                     "%s: the sweep did not reach both outcomes", name));
    pa_tb_log::check(last_before < first_after, $sformatf(
                     "%s: outcomes are not ordered in time (earlier at %0d, later at %0d)", name,
                     last_before, first_after));
    pa_tb_log::check(first_after >= low && first_after <= high && last_before == first_after - 1,
                     $sformatf(
                     "%s: the later outcome starts at offset %0d (earlier up to %0d), expected %0d to %0d",
                     name, first_after, last_before, low, high));
    return first_after;
  endfunction
endclass

localparam int TINY_LENGTH = 16;
localparam int TINY_SAMPLES = 2 * TINY_LENGTH;
localparam int MEDIUM_LENGTH = 64;

function automatic pa_tb_job tiny_job(int tag);
  pa_tb_job job = new_job("tiny", tag, 0, TINY_LENGTH, 8, 1);
  job.excl = 1;
  return job;
endfunction

// Index of the first selection of the job that starts next
task automatic wait_job_start(input int starts_before, output longint first_index);
  longint deadline = cycle + 60_000;
  while (probe_first_count <= starts_before && cycle < deadline) @(negedge clk);
  first_index = probe_first_index;
  if (cycle >= deadline) pa_tb_log::error("no job start seen");
endtask

// Strobe cycle of port 0 input index k, drawn or not
function automatic longint strobe_cycle(longint k);
  longint last = streams[0].size() - 1;
  return streams[0].edge_cycle[last] + STROBE_CYCLES * (k - last);
endfunction

// Reads, pops and checks every report in the FIFO
task automatic drain_reports();
  bit [31:0] status;
  read_status(status);
  repeat (status[7:4]) begin
    pa_tb_report report;
    longint      seen = cycle;
    host.read_report(report);
    host.pop();
    scoreboard.check_report(report, seen);
  end
endtask

// Cycle of the probe row of the next pass
task automatic wait_row(output longint row);
  longint previous = probe_row_cycle;
  longint deadline = cycle + 60_000;
  while (probe_row_cycle == previous && cycle < deadline) @(negedge clk);
  if (cycle >= deadline) pa_tb_log::error("no cell rows seen");
  row = probe_row_cycle;
endtask

task automatic wait_written(input int count_before, input longint limit);
  longint deadline = cycle + limit;
  while (probe_written_count <= count_before && cycle < deadline) @(negedge clk);
  if (cycle >= deadline) pa_tb_log::error("no report entered the result FIFO");
endtask

task automatic test_collisions();
  pa_tb_code  code;
  pa_tb_sweep sweep;
  longint     report_delay;
  longint     start_delay;
  int         transition [2];
  int         tag = 1;
  setup(3_000_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);

  // ---- Abort at the last selection ----
  // A tiny job's selections are every fourth strobe, so its last one is
  // known from its first. Each job reports before the next is submitted.
  sweep = new("abort at the last selection");
  for (int offset = -3; offset <= 6; offset++) begin
    pa_tb_job        job = tiny_job(tag++);
    longint          first;
    longint          last;
    longint          at_cycle;
    bit              accepted;
    bit       [31:0] value;
    int              count = probe_first_count;
    int              reports_before = scoreboard.reports;
    host.submit_ok(job);
    wait_job_start(count, first);
    read_status(value);
    last = first + 4 * (TINY_SAMPLES - 1);
    at_cycle = strobe_cycle(last) + offset;
    host.abort_at(value[11:9], 0, at_cycle, accepted);
    if (!accepted) begin
      host.read_ok(REG_ERROR, value);
      pa_tb_log::check(value[3:0] == ERR_ABORT_SEQ, $sformatf(
                       "refused abort at offset %0d leaves ERROR %0d", offset, value[3:0]));
    end
    // Within four cycles of the strobe the order is free (section 8)
    if (offset < 0 || offset > 4)
      pa_tb_log::check(accepted == (offset < 0), $sformatf(
                       "abort at offset %0d from the last selection: accepted %0d", offset,
                       accepted));
    wait_reports(reports_before + 1, 40_000);
    begin
      pa_tb_report report = scoreboard.all_reports[$];
      pa_tb_log::check(report.aborted == accepted, $sformatf(
                       "abort at offset %0d: accepted %0d, report ABORTED %0d", offset, accepted,
                       report.aborted));
      if (!report.aborted)
        pa_tb_log::check(report.start == first, $sformatf(
                         "first selection %0d seen at the start, report START %0d", first,
                         report.start));
    end
    sweep.add(offset, !accepted);
    if (offset == 0) collision_coverage.sample(COLLIDE_ABORT_LAST);
    if (offset == 1) collision_coverage.sample(COLLIDE_ABORT_AFTER_LAST);
  end
  void'(sweep.judge_range(0, 5));

  // ---- Pop and IRQ_STATUS at a report's entry ----
  // The reader stops, so that only the sweep pops. Rows reach the peak search
  // at a steady pace, so a late row of the pass times the report's entry.
  host.stop_reader();
  begin
    pa_tb_job job = tiny_job(tag++);
    longint   row;
    int       written = probe_written_count;
    row = probe_row_cycle;
    host.submit_ok(job);
    wait_written(written, 40_000);
    report_delay = probe_written_cycle - probe_row_cycle;
    pa_tb_log::info($sformatf("report written %0d cycles after row %0d", report_delay, PROBE_ROW));
    drain_reports();
  end

  sweep = new("pop at entry, FIFO empty");
  for (int offset = -3; offset <= 6; offset++) begin
    pa_tb_job        job = tiny_job(tag++);
    longint          at_cycle;
    bit              error;
    bit       [31:0] value;
    int              written = probe_written_count;
    host.submit_ok(job);
    wait_row(at_cycle);
    at_cycle += report_delay + offset;
    host.transfer_at(1'b1, REG_CMD, 32'h1 << CMD_POP, at_cycle, value, error);
    wait_written(written, 40_000);
    read_status(value);
    if (error) begin
      host.read_ok(REG_ERROR, value);
      pa_tb_log::check(value[3:0] == ERR_POP_EMPTY, $sformatf("refused POP leaves ERROR %0d",
                                                              value[3:0]));
      read_status(value);
      pa_tb_log::check(value[7:4] == 1, $sformatf(
                       "refused POP at entry: RESULTS %0d, expected 1", value[7:4]));
      drain_reports();
    end else begin
      pa_tb_log::check(value[7:4] == 0, $sformatf(
                       "accepted POP at entry: RESULTS %0d, expected 0", value[7:4]));
      scoreboard.skip_job();
    end
    sweep.add(int'(at_cycle - probe_written_cycle), !error);
    if (at_cycle == probe_written_cycle) collision_coverage.sample(COLLIDE_POP_ENTRY_EMPTY);
  end
  sweep.judge(1);

  // With a report held, a pop at the entry always takes the old head
  for (int offset = -1; offset <= 1; offset++) begin
    pa_tb_job        job = tiny_job(tag++);
    longint          at_cycle;
    bit              error;
    bit       [31:0] value;
    int              written = probe_written_count;
    int              reports_before;
    if (offset == -1) begin
      pa_tb_job held = tiny_job(tag++);
      host.submit_ok(held);
      wait_written(written, 60_000);
      written = probe_written_count;
    end
    host.submit_ok(job);
    wait_row(at_cycle);
    at_cycle += report_delay + offset;
    host.transfer_at(1'b1, REG_CMD, 32'h1 << CMD_POP, at_cycle, value, error);
    wait_written(written, 40_000);
    pa_tb_log::check(!error, $sformatf("POP at offset %0d with a report held refused", offset));
    read_status(value);
    pa_tb_log::check(value[7:4] == 1, $sformatf(
                     "POP at entry with a report held: RESULTS %0d, expected 1", value[7:4]));
    scoreboard.skip_job();
    if (offset == 1) begin
      reports_before = scoreboard.reports;
      drain_reports();
      pa_tb_log::check(scoreboard.reports == reports_before + 1, "the new report was not kept");
    end
    if (at_cycle == probe_written_cycle) collision_coverage.sample(COLLIDE_POP_ENTRY_HELD);
    pa_tb_log::info($sformatf("pop with a report held at offset %0d",
                              int'(at_cycle - probe_written_cycle)));
  end

  sweep = new("IRQ_STATUS clear at JOB_DONE");
  for (int offset = -2; offset <= 2; offset++) begin
    pa_tb_job        job = tiny_job(tag++);
    longint          at_cycle;
    bit              error;
    bit       [31:0] value;
    int              written = probe_written_count;
    host.submit_ok(job);
    host.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_JOB_DONE);
    host.read_ok(REG_IRQ_STATUS, value);
    pa_tb_log::check(!value[IRQ_JOB_DONE], "JOB_DONE not cleared before the sweep");
    wait_row(at_cycle);
    at_cycle += report_delay + offset;
    host.transfer_at(1'b1, REG_IRQ_STATUS, 32'h1 << IRQ_JOB_DONE, at_cycle, value, error);
    pa_tb_log::check(!error, "IRQ_STATUS write refused");
    wait_written(written, 40_000);
    host.read_ok(REG_IRQ_STATUS, value);
    sweep.add(int'(at_cycle - probe_written_last_cycle), !value[IRQ_JOB_DONE]);
    if (at_cycle == probe_written_last_cycle) collision_coverage.sample(COLLIDE_IRQ_SET);
    drain_reports();
  end
  sweep.judge(1);
  host.reader_on = 1;

  // ---- Submit and flush at the head job's start ----
  // A job of 128 samples runs with four queued, whose windows are loaded
  // long before it ends. The head then starts a fixed delay after the
  // running job's last selection. The head is aborted and the queue flushed
  // after each trial, so that no interval meets the FFT of another.
  start_delay = -1;
  for (int kind = 0; kind < 2; kind++) begin
    sweep = new(kind == 0 ? "submit at the head start" : "flush at the head start");
    for (int offset = -3; offset <= 2; offset++) begin
      pa_tb_job        collider;
      longint          first;
      longint          last_cycle;
      longint          at_cycle;
      bit              accepted;
      bit              error;
      bit              started;
      int              code;
      bit       [31:0] status;
      bit       [31:0] value;
      int              count;

      wait_idle(100_000);
      count = probe_first_count;
      host.submit_ok(new_job("running", tag++, 0, MEDIUM_LENGTH, 8, 1));
      wait_job_start(count, first);
      last_cycle = strobe_cycle(first + 4 * (2 * MEDIUM_LENGTH - 1));
      for (int q = 0; q < JOB_QUEUE_DEPTH; q++)
        host.submit_ok(new_job("queued", tag++, 0, MEDIUM_LENGTH, 8, 1));
      collider = new_job("collider", tag++, 0, MEDIUM_LENGTH, 8, 1);
      if (kind == 0) host.stage(collider);
      count = probe_start_count;

      if (start_delay < 0) begin
        while (probe_start_count == count) @(negedge clk);
        start_delay = probe_start_cycle - last_cycle;
        pa_tb_log::info($sformatf("head starts %0d cycles after the last selection", start_delay));
        offset--;
      end else begin
        at_cycle = last_cycle + start_delay + offset;
        if (kind == 0) begin
          host.submit_at(collider, at_cycle, accepted, code);
          if (!accepted)
            pa_tb_log::check(code == ERR_QUEUE_FULL, $sformatf(
                             "submit at the start refused with %0d", code));
        end else begin
          host.transfer_at(1'b1, REG_CMD, 32'h1 << CMD_FLUSH, at_cycle, value, error);
          pa_tb_log::check(!error, "FLUSH refused");
        end
        while (probe_start_count == count && cycle < at_cycle + 200) @(negedge clk);
        started = probe_start_count != count;
        read_status(status);
        if (kind == 0) begin
          pa_tb_log::check(started, "the head job did not start");
          pa_tb_log::check(status[2:0] == (accepted ? 4 : 3), $sformatf(
                           "submit %s at offset %0d leaves %0d queued", accepted ? "accepted" :
                           "refused", at_cycle - probe_start_cycle, status[2:0]));
          sweep.add(int'(at_cycle - probe_start_cycle), accepted);
          if (at_cycle == probe_start_cycle) collision_coverage.sample(COLLIDE_SUBMIT_START);
        end else begin
          longint reference = started ? probe_start_cycle : last_cycle + start_delay;
          pa_tb_log::check(status[2:0] == 0, $sformatf("%0d jobs queued after FLUSH", status[2:0]));
          pa_tb_log::check(status[8] == started, $sformatf(
                           "STATUS %h after FLUSH, head started %0d", status, started));
          scoreboard.drop_newest(started ? 3 : 4);
          sweep.add(int'(at_cycle - reference), started);
          if (started && at_cycle == probe_start_cycle)
            collision_coverage.sample(COLLIDE_FLUSH_START);
        end
      end

      // Clear the head and the queue for the next trial. The abort keeps
      // clear of the strobes of selections.
      read_status(status);
      if (status[8]) begin
        longint selection = probe_sel_cycle;
        while (probe_sel_cycle == selection) @(negedge clk);
        host.abort_at(status[11:9], 0, probe_sel_cycle + 8, accepted);
        pa_tb_log::check(accepted, "ABORT of the started head refused");
      end
      if (status[2:0] != 0) begin
        host.write_ok(REG_CMD, 32'h1 << CMD_FLUSH);
        scoreboard.drop_newest(status[2:0]);
      end
    end
    // The start probe is the sequencer's command to the front end, which may
    // follow the queue's start by a cycle. Submit and flush must change at
    // the same cycle.
    transition[kind] = sweep.judge_range(-1, 0);
  end
  pa_tb_log::check(transition[0] == transition[1], $sformatf(
                   "submit changes outcome at offset %0d, flush at %0d", transition[0],
                   transition[1]));

  // The last running job completes and is checked in full
  begin
    bit [31:0] status;
    read_status(status);
    if (status[2:0] != 0) begin
      host.write_ok(REG_CMD, 32'h1 << CMD_FLUSH);
      scoreboard.drop_newest(status[2:0]);
    end
    if (!status[8]) host.submit_ok(new_job("long", tag++, 0, 4092, 8, 1));
  end
  wait_idle(400_000);
  check_idle_status("after the sweeps");
endtask
