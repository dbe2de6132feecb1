// ============================================================================
// pa_tb_tests.svh : tests and helpers of the top-level testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Reset and set-up
// ----------------------------------------------------------------------------
localparam int LOWPASS_TAPS[8] = '{3, 9, 18, 26, 26, 18, 9, 3};
localparam int BOXCAR_TAPS[4] = '{24, 40, 40, 24};
localparam int LOWPASS_SHIFT = 8;
localparam int BOXCAR_SHIFT = 9;
localparam int START_LEAD = 240;

function automatic void after_reset();
  scoreboard.reset();
  monitor.reset();
  host.reset_state();
  foreach (blankers[p]) blankers[p].reset();
endfunction

// Releases rst_n on a falling edge with a strobe on both ports in the first
// cycle. With an address, an APB read is set up in that same cycle.
task automatic release_reset(input bit with_read, input bit [ADDR_W-1:0] address,
                             output bit [31:0] value, output longint first_cycle);
  bit error;
  value = 0;
  @(posedge clk);
  adc_restart = 1;
  fork
    begin
      @(negedge clk);
      rst_n       = 1'b1;
      first_cycle = cycle;
    end
    if (with_read) begin
      host.read(address, value, error);
      if (error) pa_tb_log::error($sformatf("read of %h in the first cycle refused", address));
    end
  join
endtask

task automatic assert_reset(input int cycles);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
endtask

task automatic load_default_taps();
  int lowpass[] = new[8];
  int boxcar [] = new[4];
  foreach (lowpass[t]) lowpass[t] = LOWPASS_TAPS[t];
  foreach (boxcar[t]) boxcar[t] = BOXCAR_TAPS[t];
  for (int port = 0; port < (PORT1_EN ? NUM_PORTS : 1); port++) begin
    host.load_taps(port, 0, lowpass);
    host.load_taps(port, 1, boxcar);
  end
endtask

task automatic setup(input longint limit);
  bit [31:0] ignored;
  longint    first_cycle;
  cycle_limit = limit;
  adc_enable  = 1;
  rst_n       = 1'b0;
  repeat (8) @(posedge clk);
  release_reset(0, REG_ID, ignored, first_cycle);
  after_reset();
  host.reader_on = 1;
  load_default_taps();
endtask

// ----------------------------------------------------------------------------
// Jobs and satellites
// ----------------------------------------------------------------------------
function automatic pa_tb_job new_job(string name, int tag, int code_buf, int code_len, int npart,
                                     int intervals);
  pa_tb_job job = new(name);
  job.tag        = tag;
  job.code_buf   = code_buf;
  job.code_len   = code_len;
  job.npart      = npart;
  job.k_m1       = intervals - 1;
  job.out_shift  = LOWPASS_SHIFT;
  job.dump_shift = 4;
  job.mag_shift  = 6;
  job.excl       = 2;
  job.carr_start = 32'h0064_0000;
  return job;
endfunction

function automatic void use_bank(pa_tb_job job, int bank);
  job.tap_bank  = bank;
  job.out_shift = bank ? BOXCAR_SHIFT : LOWPASS_SHIFT;
endfunction

// Index of the pass-0 start of a job submitted now that starts at once
function automatic longint predict_start(pa_tb_job job, longint lead = START_LEAD);
  longint word = job.code_word(0);
  longint first = ((longint'(1) << 31) + word - 1) / word - 1;
  return streams[job.port].size() + lead + (first + 1) * (longint'(1) << job.presum) - 1;
endfunction

// Satellite whose replica sample is n + E_c + hyp for pass `pass` of a job
// that starts at `start`, at `residual` Hz from that pass's carrier
function automatic pa_tb_satellite place(pa_tb_job job, pa_tb_code code, real hyp, real residual,
                                         real cn0, longint start, int pass = 0);
  pa_tb_satellite satellite;
  real group = real'(1 << job.presum);
  int ntaps_m1 = host.ntaps_shadow[job.port][job.tap_bank];
  real delay = (group - 1.0) / 2.0 + real'(ntaps_m1) / 2.0 * group;
  real chip_rate = job.sample_rate(pass) / job.spc();
  real phase = (hyp + real'(job.code_offset(
      pass
  ))) / job.spc() + real'(job.sec_start) * job.code_len;
  satellite = new(
      job.port,
      code,
      chip_rate,
      0.0,
      residual + job.center_frequency(pass),
      cn0,
      job.mode == MODE_BOC_DIR
  );
  satellite.chip_phase = phase - chip_rate * (real'(start) - delay) / ADC_RATE;
  satellite.carrier_phase = rng.uniform() * 6.283185307179586;
  plant.add_satellite(satellite);
  return satellite;
endfunction

function automatic real bin_width(pa_tb_job job, int pass = 0);
  real partial = real'(job.interval_length()) / (job.npart * job.sample_rate(pass));
  return 1.0 / (16.0 * partial);
endfunction

// Another satellite of a code that no job searches
function automatic void add_other_satellite(int port, real cn0);
  pa_tb_code code = pa_tb_code::random(4092, rng);
  pa_tb_satellite satellite = new(
      port, code, 10.23e6, rng.uniform() * 4092.0, rng.uniform() * 8.0e3 - 4.0e3, cn0
  );
  plant.add_satellite(satellite);
endfunction

task automatic wait_idle(input longint limit);
  longint deadline = cycle + limit;
  while (!(scoreboard.idle() && host.seen == 0)) begin
    if (cycle > deadline) begin
      pa_tb_log::error($sformatf("jobs still pending after %0d cycles", limit));
      return;
    end
    repeat (500) @(posedge clk);
  end
endtask

task automatic wait_cycles(input longint cycles);
  repeat (cycles) @(posedge clk);
endtask

task automatic read_status(output bit [31:0] status);
  host.read_ok(REG_STATUS, status);
endtask

task automatic wait_running(input longint limit);
  bit [31:0] status;
  longint    deadline = cycle + limit;
  do begin
    read_status(status);
    if (cycle > deadline) begin
      pa_tb_log::error("job did not start");
      return;
    end
  end while (!status[8]);
endtask

// Job context of the n-th job that reported since reset
function automatic pa_tb_job_context job_context(int index);
  if (index >= scoreboard.history.size()) begin
    pa_tb_log::error($sformatf("job %0d has not reported", index));
    return null;
  end
  return scoreboard.history[index];
endfunction

// Top peak of a pass within one hypothesis and one bin of the truth
function automatic void check_found(pa_tb_job_context found, int pass, pa_tb_satellite satellite,
                                    string what, real tolerance = 1.0);
  pa_tb_pass_result result = null;
  real              hyp;
  real              bin;
  if (found == null) return;
  foreach (found.results[r]) if (found.results[r].pass == pass) result = found.results[r];
  if (result == null) begin
    pa_tb_log::error($sformatf("%s: no replayed result of pass %0d", what, pass));
    return;
  end
  pa_tb_truth(found.job, pass, result.start_index, result.first_sample, satellite, hyp, bin);
  pa_tb_log::info($sformatf(
                  "%s: pass %0d top %0d at h %0d bin %0d, truth h %.1f bin %.2f",
                  what,
                  pass,
                  result.value[0],
                  result.hyp[0],
                  result.bin[0],
                  hyp,
                  bin
                  ));
  pa_tb_log::check(pa_tb_near(result.hyp[0], hyp, tolerance, 1024.0) && pa_tb_near(
                   result.bin[0], bin, 1.0, 16.0), $sformatf(
                   "%s: top peak at h %0d bin %0d, satellite at h %.1f bin %.2f",
                   what,
                   result.hyp[0],
                   result.bin[0],
                   hyp,
                   bin
                   ));
endfunction

function automatic void check_reports(pa_tb_job_context found, int normal, bit aborted,
                                      string what);
  int count_normal = 0;
  int count_aborted = 0;
  if (found == null) return;
  foreach (found.reports[r]) begin
    if (found.reports[r].aborted) count_aborted++;
    else count_normal++;
  end
  pa_tb_log::check(count_normal == normal && count_aborted == aborted && found.done, $sformatf(
                   "%s: %0d reports and %0d aborted, expected %0d and %0d",
                   what,
                   count_normal,
                   count_aborted,
                   normal,
                   aborted
                   ));
endfunction

task automatic check_idle_status(input string what);
  bit [31:0] status;
  read_status(status);
  pa_tb_log::check(
      status[2:0] == 0 && status[7:4] == 0 && !status[8] && !status[12] && status[19:16] == 0,
      $sformatf("%s: STATUS %h is not idle", what, status));
endtask

// ----------------------------------------------------------------------------
// model_selfcheck
// ----------------------------------------------------------------------------
task automatic test_model_selfcheck();
  pa_tb_selfcheck::run(seed);
endtask

// ----------------------------------------------------------------------------
// smoke_regs
// ----------------------------------------------------------------------------
task automatic test_smoke_regs();
  bit     [31:0] value;
  bit     [31:0] expected;
  bit            error;
  longint        first_cycle;
  bit     [15:0] job_address [12];
  bit     [31:0] job_mask    [12];

  cycle_limit = 20000;
  adc_enable  = 1;
  rst_n       = 1'b0;
  repeat (4) @(posedge clk);
  host.probe_reset(6);

  // Read of ID in the first cycle after reset
  release_reset(1, REG_ID, value, first_cycle);
  after_reset();
  expected = {16'h5041, 4'd1, 4'd0, 5'b0, BLANKING_EN, BOC_DIRECT_EN, PORT1_EN};
  pa_tb_log::check(value[31:8] == expected[31:8] && value[2:0] == expected[2:0], $sformatf(
                   "ID reads %h in the first cycle, expected %h", value, expected));
  pa_tb_log::check(host.last_waits == 1, $sformatf(
                   "read took %0d wait states, expected 1", host.last_waits));
  pa_tb_log::check(streams[0].size() > 0 && streams[0].edge_cycle[0] == first_cycle,
                   "the strobe in the first cycle after reset was not index 0");

  // Reset values
  host.read_ok(REG_STATUS, value);
  pa_tb_log::check(value == 0, $sformatf("STATUS resets to %h", value));
  host.read_ok(REG_IRQ_STATUS, value);
  pa_tb_log::check(value == 0, $sformatf("IRQ_STATUS resets to %h", value));
  host.read_ok(REG_IRQ_ENABLE, value);
  pa_tb_log::check(value == 0, $sformatf("IRQ_ENABLE resets to %h", value));
  host.read_ok(REG_ERROR, value);
  pa_tb_log::check(value == 0, $sformatf("ERROR resets to %h", value));
  for (int w = 0; w < RESULT_WORDS; w++) begin
    host.read_ok(REG_RESULT + 4 * w, value);
    pa_tb_log::check(value == 0, $sformatf("RESULT%0d of an empty FIFO reads %h", w, value));
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit [ADDR_W-1:0] base = REG_PORT_BASE + port * PORT_STRIDE;
    host.read_ok(base + PORT_BLANK_CFG, value);
    pa_tb_log::check(value == 0, $sformatf("port %0d BLANK_CFG resets to %h", port, value));
    host.read_ok(base + PORT_BLANK_COUNT, value);
    pa_tb_log::check(value == 0, $sformatf("port %0d BLANK_COUNT resets to %h", port, value));
    host.read_ok(base + PORT_BANK0_NTAPS, value);
    pa_tb_log::check(value == 0, $sformatf("port %0d BANK0_NTAPS resets to %h", port, value));
  end
  pa_tb_log::check(irq === 1'b0, "irq is not low after reset");

  // Writes take no wait state, and pstrb selects bytes
  host.write_ok(REG_IRQ_ENABLE, 32'h7, 4'b0010);
  pa_tb_log::check(host.last_waits == 0, $sformatf(
                   "write took %0d wait states, expected 0", host.last_waits));
  host.read_ok(REG_IRQ_ENABLE, value);
  pa_tb_log::check(value == 0, $sformatf("IRQ_ENABLE %h after a write without byte 0", value));
  host.write_ok(REG_IRQ_ENABLE, 32'h7, 4'b0001);
  host.read_ok(REG_IRQ_ENABLE, value);
  pa_tb_log::check(value[2:0] == 3'h7, $sformatf("IRQ_ENABLE reads %h", value));
  host.write_ok(REG_JOB_CARR_STEP, 32'h1122_3344);
  host.write_ok(REG_JOB_CARR_STEP, 32'hAABB_CCDD, 4'b0101);
  host.read_ok(REG_JOB_CARR_STEP, value);
  pa_tb_log::check(value == 32'h11BB_33DD, $sformatf(
                   "JOB_CARR_STEP reads %h after a write with pstrb 0101", value));

  // Staging registers keep their fields
  job_address = '{
      REG_JOB_MODE,
      REG_JOB_SHIFT,
      REG_JOB_CODE,
      REG_JOB_STEPS,
      REG_JOB_SEC_CODE,
      REG_JOB_SEC,
      REG_JOB_CARR_START,
      REG_JOB_CARR_STEP,
      REG_JOB_RATE,
      REG_JOB_CDOPP_START,
      REG_JOB_CDOPP_STEP,
      REG_JOB_LOBE
  };
  job_mask = '{
      32'h0FFF_FFFF,
      32'h000F_FF1F,
      32'h3FFF_3FFF,
      32'h00FF_FF07,
      32'hFFFF_FFFF,
      32'h0000_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  foreach (job_address[r]) begin
    bit [31:0] pattern = rng.bits32();
    host.write_ok(job_address[r], pattern);
    host.read_ok(job_address[r], value);
    pa_tb_log::check((value & job_mask[r]) == (pattern & job_mask[r]), $sformatf(
                     "staging register %h reads %h after %h", job_address[r], value, pattern));
  end

  // Write-only registers read as zero
  host.read_ok(REG_CMD, value);
  pa_tb_log::check(value == 0, $sformatf("CMD reads %h", value));
  host.read_ok(REG_ABORT, value);
  pa_tb_log::check(value == 0, $sformatf("ABORT reads %h", value));
  host.write_ok(REG_CODE_BASE, 32'hFFFF_FFFF);
  host.read_ok(REG_CODE_BASE, value);
  pa_tb_log::check(value == 0, $sformatf("CODE0 word 0 reads %h", value));

  // A command acts only with byte 0 strobed
  host.write(REG_CMD, 32'h1 << CMD_POP, error, 4'b0010);
  pa_tb_log::check(!error, "POP without byte 0 strobed was refused, so it acted");

  // Error interrupt
  host.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
  host.expect_refusal(1, REG_CMD, 32'h1 << CMD_POP, ERR_POP_EMPTY, "POP of an empty FIFO");
  host.read_ok(REG_IRQ_STATUS, value);
  pa_tb_log::check(value == (32'h1 << IRQ_ERROR), $sformatf("IRQ_STATUS reads %h", value));
  @(posedge clk);
  pa_tb_log::check(irq === 1'b1, "irq is not high with ERROR enabled and set");
  host.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
  host.read_ok(REG_IRQ_STATUS, value);
  pa_tb_log::check(value == 0, $sformatf("IRQ_STATUS reads %h after clearing", value));
  @(posedge clk);
  pa_tb_log::check(irq === 1'b0, "irq is still high after clearing");

  // Port registers
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit [ADDR_W-1:0] base = REG_PORT_BASE + port * PORT_STRIDE;
    bit              present = (port == 0) || PORT1_EN;
    host.write_ok(base + PORT_BLANK_CFG, 32'h8000_0A0E);
    host.read_ok(base + PORT_BLANK_CFG, value);
    expected = (present && BLANKING_EN) ? 32'h8000_0A0E : 32'h0;
    pa_tb_log::check(value == expected, $sformatf(
                     "port %0d BLANK_CFG reads %h, expected %h", port, value, expected));
    host.write_ok(base + PORT_BLANK_CFG, 32'h0);
    host.write_ok(base + PORT_BANK1_NTAPS, 32'd21);
    host.read_ok(base + PORT_BANK1_NTAPS, value);
    expected = present ? 32'd21 : 32'd0;
    pa_tb_log::check(value[4:0] == expected[4:0], $sformatf(
                     "port %0d BANK1_NTAPS reads %h", port, value));
    host.write_ok(base + PORT_BANK1_TAPS + 12, 32'h80FF_7F01);
    host.read_ok(base + PORT_BANK1_TAPS + 12, value);
    expected = present ? 32'h80FF_7F01 : 32'h0;
    pa_tb_log::check(value == expected, $sformatf("port %0d bank 1 taps 12-15 read %h", port, value
                     ));
  end
endtask

// ----------------------------------------------------------------------------
// bpsk10_single
// ----------------------------------------------------------------------------
task automatic test_bpsk10_single();
  pa_tb_code             code;
  pa_tb_job              job;
  pa_tb_satellite        satellite;
  bit             [31:0] value;
  setup(1_200_000);
  code = pa_tb_code::random(10230, rng);
  host.load_code(0, code);
  host.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_JOB_DONE);

  job       = new_job("single", 8'h21, 0, 10230, 13, 2);
  job.excl  = 3;
  satellite = place(job, code, 400.0, 2.0 * bin_width(job), 47.0, predict_start(job));
  add_other_satellite(0, 45.0);
  host.submit_ok(job);
  wait_idle(1_100_000);

  check_reports(job_context(0), 1, 0, "single pass");
  check_found(job_context(0), 0, satellite, "single pass");
  host.read_ok(REG_IRQ_STATUS, value);
  pa_tb_log::check(value[IRQ_JOB_DONE], "JOB_DONE is not set after the last report");
  pa_tb_log::check(irq === 1'b1, "irq is low with JOB_DONE enabled and set");
  check_idle_status("after the pass");
  pa_tb_log::info($sformatf("worst report latency %0d cycles", scoreboard.worst_latency));
endtask

// ----------------------------------------------------------------------------
// back_to_back_jobs
// ----------------------------------------------------------------------------
task automatic test_back_to_back_jobs();
  pa_tb_code      code_a;
  pa_tb_code      code_b;
  pa_tb_job       job_a;
  pa_tb_job       job_b;
  pa_tb_satellite satellite_a;
  pa_tb_satellite satellite_b;
  longint         start_a;
  setup(1_600_000);
  code_a = pa_tb_code::random(10230, rng);
  code_b = pa_tb_code::random(10230, rng);
  host.load_code(0, code_a);
  host.load_code(1, code_b);

  // The two jobs differ in P, shifts, X, tag, code buffer and tap bank
  job_a            = new_job("A", 5, 0, 10230, 13, 2);
  job_a.mag_shift  = 5;
  job_a.dump_shift = 4;
  job_a.excl       = 3;
  job_b            = new_job("B", 6, 1, 10230, 16, 1);
  job_b.mag_shift  = 2;
  job_b.dump_shift = 3;
  job_b.excl       = 0;
  job_b.carr_start = 32'hFFF0_0000;
  use_bank(job_b, 1);

  start_a = predict_start(job_a, START_LEAD + 30);
  satellite_a = place(job_a, code_a, 150.0, -3.0 * bin_width(job_a), 47.0, start_a);
  satellite_b =
      place(job_b, code_b, 870.0, 5.0 * bin_width(job_b), 47.0, start_a + 4 * 2 * 20460 + 4);
  host.submit_ok(job_a);
  host.submit_ok(job_b);
  wait_idle(1_500_000);

  check_reports(job_context(0), 1, 0, "job A");
  check_reports(job_context(1), 1, 0, "job B");
  check_found(job_context(0), 0, satellite_a, "job A");
  check_found(job_context(1), 0, satellite_b, "job B");
  check_idle_status("after both jobs");
endtask

// ----------------------------------------------------------------------------
// errors
// ----------------------------------------------------------------------------
task automatic test_errors();
  pa_tb_code        code_a;
  pa_tb_code        code_b;
  pa_tb_job         job_a;
  pa_tb_job         job_b;
  pa_tb_job         bad;
  bit        [31:0] status;
  bit        [31:0] value;
  bit               accepted;
  bit               refused;
  int               code;
  setup(400_000);
  code_a = pa_tb_code::random(4092, rng);
  code_b = pa_tb_code::random(4092, rng);
  host.load_code(0, code_a);
  host.load_code(1, code_b);
  host.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);

  // POP_EMPTY and ABORT_SEQ with nothing running
  host.reader_on = 0;
  host.expect_refusal(1, REG_CMD, 32'h1 << CMD_POP, ERR_POP_EMPTY, "POP of an empty FIFO");
  host.expect_refusal(1, REG_ABORT, 0, ERR_ABORT_SEQ, "ABORT with no job running");
  host.read_ok(REG_IRQ_STATUS, value);
  pa_tb_log::check(value[IRQ_ERROR], "IRQ_STATUS.ERROR is not set after a refusal");
  host.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
  host.reader_on = 1;

  // ADDRESS
  host.expect_refusal(0, 16'h001C, 0, ERR_ADDRESS, "read of 0x001C");
  host.expect_refusal(1, 16'h0070, 1, ERR_ADDRESS, "write of 0x0070");
  host.expect_refusal(0, 16'h00A8, 0, ERR_ADDRESS, "read of 0x00A8");
  host.expect_refusal(0, 16'h0200, 0, ERR_ADDRESS, "read of 0x0200");
  host.expect_refusal(1, 16'h1500, 1, ERR_ADDRESS, "write of 0x1500");
  host.expect_refusal(0, 16'h2000, 0, ERR_ADDRESS, "read of 0x2000");
  host.expect_refusal(1, 16'hFFFC, 1, ERR_ADDRESS, "write of 0xFFFC");

  // RANGE, a partial code write first
  host.expect_refusal(1, REG_CODE_BASE + 4, 32'h1234, ERR_RANGE, "code write with pstrb 0111",
                      4'b0111);
  for (int trial = 0; trial < 14; trial++) begin
    bad = new_job("bad", 9, 0, 4092, 8, 1);
    case (trial)
      0: bad.npart = 7;
      1: bad.npart = 17;
      2: bad.periods_m1 = 1;
      3: bad.out_shift = 24;
      4: bad.code_len = 15;
      5: bad.code_len = 10231;
      6: bad.start_chip = 4092;
      7: bad.start_sample = 2;
      8: begin
        bad.sec_len_m1 = 3;
        bad.sec_start  = 4;
      end
      9: bad.rate = 0;
      10: bad.rate = 32'h4100_0001;
      11: bad.cdopp_start = 32'h0010_0001;
      12: bad.cdopp_start = -32'sh0010_0001;
      default: bad.cdopp_step = 32'h0000_1001;
    endcase
    host.submit(bad, accepted, code);
    pa_tb_log::check(!accepted && code == ERR_RANGE, $sformatf(
                     "out-of-range job %0d: accepted %0d code %0d", trial, accepted, code));
  end

  // ABSENT in the minimal build
  if (!PORT1_EN) begin
    bad      = new_job("port 1", 9, 0, 4092, 8, 1);
    bad.port = 1;
    host.submit(bad, accepted, code);
    pa_tb_log::check(!accepted && code == ERR_ABSENT, $sformatf(
                     "port 1 job: accepted %0d code %0d", accepted, code));
  end
  if (!BOC_DIRECT_EN) begin
    bad      = new_job("direct BOC", 9, 0, 1364, 8, 1);
    bad.mode = MODE_BOC_DIR;
    host.submit(bad, accepted, code);
    pa_tb_log::check(!accepted && code == ERR_ABSENT, $sformatf(
                     "direct BOC job: accepted %0d code %0d", accepted, code));
    bad.npart = 3;
    host.submit(bad, accepted, code);
    pa_tb_log::check(!accepted && code == ERR_ABSENT, $sformatf(
                     "direct BOC job out of range: accepted %0d code %0d", accepted, code));
  end

  // A running job holds its buffer and bank
  job_a               = new_job("A", 1, 0, 4092, 8, 2);
  job_a.code_steps_m1 = 3;
  host.submit_ok(job_a);
  wait_running(5000);
  host.expect_refusal(1, REG_CODE_BASE + 8, 32'h5555_5555, ERR_CODE_BUSY,
                      "code write to the running job's buffer");
  host.expect_refusal(1, REG_PORT_BASE + PORT_BANK0_TAPS, 32'h0101_0101, ERR_BANK_BUSY,
                      "tap write to the running job's bank");
  host.expect_refusal(1, REG_PORT_BASE + PORT_BANK0_NTAPS, 32'd3, ERR_BANK_BUSY,
                      "NTAPS write to the running job's bank");
  host.write_ok(REG_CODE_BASE + CODE_STRIDE + 4 * 127, code_b.buffer_word(127));
  host.write_ok(REG_PORT_BASE + PORT_BANK1_NTAPS, 3);

  // Four queued jobs fill the queue and hold buffer 1 and bank 1
  for (int q = 0; q < JOB_QUEUE_DEPTH; q++) begin
    job_b = new_job($sformatf("queued %0d", q), 16 + q, 1, 4092, 8, 1);
    use_bank(job_b, 1);
    host.submit_ok(job_b);
  end
  read_status(status);
  pa_tb_log::check(status[2:0] == 4, $sformatf("QUEUED reads %0d with four queued", status[2:0]));
  host.expect_refusal(1, REG_CODE_BASE + CODE_STRIDE, 32'h1, ERR_CODE_BUSY,
                      "code write to a queued job's buffer");
  host.expect_refusal(1, REG_PORT_BASE + PORT_BANK1_TAPS + 4, 32'h1, ERR_BANK_BUSY,
                      "tap write to a queued job's bank");
  if (PORT1_EN) host.write_ok(REG_PORT_BASE + PORT_STRIDE + PORT_BANK1_NTAPS, 3);

  // QUEUE_FULL comes before ABSENT and RANGE
  job_b = new_job("fifth", 30, 1, 4092, 8, 1);
  host.submit(job_b, accepted, code);
  pa_tb_log::check(!accepted && code == ERR_QUEUE_FULL, $sformatf(
                   "fifth job: accepted %0d code %0d", accepted, code));
  job_b.npart = 4;
  job_b.port  = 1;
  host.submit(job_b, accepted, code);
  pa_tb_log::check(!accepted && code == ERR_QUEUE_FULL, $sformatf(
                   "fifth job out of range: accepted %0d code %0d", accepted, code));

  // Flush, then ABORT_SEQ for the wrong sequence number, then abort
  host.command(32'h1 << CMD_FLUSH, refused);
  pa_tb_log::check(!refused, "FLUSH refused");
  read_status(status);
  scoreboard.flush(status[8]);
  pa_tb_log::check(status[2:0] == 0 && status[8] && status[11:9] == 0, $sformatf(
                   "STATUS %h after FLUSH", status));
  host.expect_refusal(1, REG_ABORT, 3, ERR_ABORT_SEQ, "ABORT of sequence number 3");
  host.abort(0, 0, accepted);
  pa_tb_log::check(accepted, "ABORT of the running job refused");
  wait_idle(100_000);
  check_reports(job_context(0), 0, 1, "aborted job");

  // Once the job has ended its buffer and bank are free
  wait_cycles(200);
  read_status(status);
  pa_tb_log::check(!status[20], $sformatf("BUSY still set after the aborted job: %h", status));
  host.write_ok(REG_CODE_BASE + 8, code_a.buffer_word(2));
  host.write_ok(REG_PORT_BASE + PORT_BANK0_NTAPS, 7);
  host.read_ok(REG_ERROR, value);
  pa_tb_log::check(value[3:0] == ERR_ABORT_SEQ, $sformatf("ERROR reads %0d", value[3:0]));

  // Four periods of a 4,092-chip direct-BOC code at P = 8 are in range
  if (BOC_DIRECT_EN) begin
    job_b              = new_job("E1 four periods", 8'hE1, 1, 4092, 8, 1);
    job_b.mode         = MODE_BOC_DIR;
    job_b.periods_m1   = 3;
    job_b.rate         = 32'h1333_3333;
    job_b.start_sample = 5;
    host.submit(job_b, accepted, code);
    pa_tb_log::check(accepted, $sformatf("four-period direct-BOC job refused with %0d", code));
    if (accepted) begin
      wait_running(5000);
      read_status(status);
      host.abort(status[11:9], 0, accepted);
      pa_tb_log::check(accepted, "ABORT of the four-period job refused");
      wait_idle(100_000);
      check_reports(job_context(1), 0, 1, "four-period job");
    end
  end
  check_idle_status("after the errors");
endtask

// ----------------------------------------------------------------------------
// host_backpressure
// ----------------------------------------------------------------------------
task automatic test_host_backpressure();
  pa_tb_code             code;
  pa_tb_job              job;
  pa_tb_satellite        satellite;
  longint                start;
  longint                release_cycle;
  bit             [31:0] status;
  bit                    held_seen = 0;
  int                    interval = 4092 * 2 * 20;
  setup(2_600_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);

  // Ten passes of one interval, and the host stops reading at once
  job               = new_job("held", 8'h33, 0, 4092, 8, 1);
  job.code_steps_m1 = 9;
  job.excl          = 3;
  start             = predict_start(job);
  satellite         = place(job, code, 708.0, 1.0 * bin_width(job), 52.0, start);
  host.reader_hold  = 1;
  host.submit_ok(job);

  // Pass 8 waits for an entry from about 8.1 intervals on
  release_cycle = cycle + 9 * interval + interval / 2;
  while (cycle < release_cycle) begin
    wait_cycles(2000);
    read_status(status);
    if (status[12]) begin
      held_seen = 1;
      pa_tb_log::check(status[19:16] == 8 && status[7:4] <= 8, $sformatf(
                       "STATUS %h while held", status));
    end
  end
  pa_tb_log::check(held_seen, "STATUS.HELD was never seen with the FIFO full");
  host.reader_hold = 0;
  wait_idle(1_000_000);

  begin
    pa_tb_job_context found = job_context(0);
    check_reports(found, 10, 0, "held job");
    if (found != null && found.results.size() == 10) begin
      pa_tb_log::check(
          found.results[8].first_sample > 8 * job.interval_length(), $sformatf(
          "pass 8 starts at n = %0d, it should have waited", found.results[8].first_sample));
      pa_tb_log::info(
          $sformatf(
          "pass 8 waited %0d intervals", found.results[8].first_sample / job.interval_length() - 8
          ));
    end
    check_found(found, 0, satellite, "pass 0");
    check_found(found, 8, satellite, "held pass 8");
  end
endtask

// ----------------------------------------------------------------------------
// abort_queued
// ----------------------------------------------------------------------------
task automatic test_abort_queued();
  pa_tb_code      code_a;
  pa_tb_code      code_b;
  pa_tb_job       job_a;
  pa_tb_job       job_b;
  pa_tb_satellite satellite_a;
  pa_tb_satellite satellite_b;
  bit             accepted;
  longint         deadline;
  setup(1_000_000);
  code_a = pa_tb_code::random(4092, rng);
  code_b = pa_tb_code::random(4092, rng);
  host.load_code(0, code_a);
  host.load_code(1, code_b);

  job_a               = new_job("A", 8'h42, 0, 4092, 8, 2);
  job_a.code_steps_m1 = 3;
  job_b               = new_job("B", 8'h41, 1, 4092, 8, 1);
  job_b.excl          = 4;
  use_bank(job_b, 1);
  satellite_a = place(job_a, code_a, 222.0, 0.0, 47.0, predict_start(job_a));
  host.submit_ok(job_a);
  host.submit_ok(job_b);

  // Abort in the middle of pass 1
  deadline = cycle + 500_000;
  while (scoreboard.history.size() == 0 || scoreboard.history[0].results.size() == 0) begin
    wait_cycles(1000);
    if (cycle > deadline) break;
  end
  wait_cycles(150_000);
  host.expect_refusal(1, REG_ABORT, 1, ERR_ABORT_SEQ, "ABORT of the queued job's number");
  satellite_b =
      place(job_b, code_b, 640.0, -2.0 * bin_width(job_b), 52.0, predict_start(job_b, 30));
  host.abort(0, 0, accepted);
  pa_tb_log::check(accepted, "ABORT of the running job refused");
  wait_idle(400_000);

  check_reports(job_context(0), 1, 1, "aborted job A");
  check_reports(job_context(1), 1, 0, "queued job B");
  check_found(job_context(0), 0, satellite_a, "job A");
  check_found(job_context(1), 0, satellite_b, "job B");
  check_idle_status("after the abort");
endtask

// ----------------------------------------------------------------------------
// reset_mid_pass
// ----------------------------------------------------------------------------
task automatic test_reset_mid_pass();
  pa_tb_code             code_a;
  pa_tb_code             code_b;
  pa_tb_job              job_a;
  pa_tb_job              job_b;
  pa_tb_job              job_c;
  pa_tb_satellite        satellite;
  bit             [31:0] value;
  longint                first_cycle;
  setup(700_000);
  code_a = pa_tb_code::random(4092, rng);
  code_b = pa_tb_code::random(4092, rng);
  host.load_code(0, code_a);
  host.load_code(1, code_b);
  job_a               = new_job("A", 8'h51, 0, 4092, 8, 2);
  job_a.code_steps_m1 = 1;
  job_b               = new_job("B", 8'h52, 1, 4092, 8, 1);
  host.submit_ok(job_a);
  host.submit_ok(job_b);
  wait_running(5000);
  wait_cycles(100_000);

  // Reset in mid-pass, with a read and strobes in the first cycle after it
  host.stop_reader();
  assert_reset(6);
  release_reset(1, REG_STATUS, value, first_cycle);
  after_reset();
  pa_tb_log::check(value == 0, $sformatf("STATUS reads %h in the first cycle after reset", value));
  pa_tb_log::check(streams[0].size() > 0 && streams[0].edge_cycle[0] == first_cycle,
                   "the strobe in the first cycle after reset was not index 0");
  host.read_ok(REG_ID, value);
  pa_tb_log::check(value[31:16] == 16'h5041, $sformatf("ID reads %h after reset", value));
  wait_cycles(40_000);
  check_idle_status("after the reset");

  // A new job runs from a clean state
  host.reader_on = 1;
  load_default_taps();
  code_a = pa_tb_code::random(4092, rng);
  host.load_code(0, code_a);
  job_c     = new_job("C", 8'h53, 0, 4092, 8, 1);
  satellite = place(job_c, code_a, 512.0, 3.0 * bin_width(job_c), 52.0, predict_start(job_c));
  host.submit_ok(job_c);
  wait_idle(300_000);
  check_reports(job_context(0), 1, 0, "job after reset");
  check_found(job_context(0), 0, satellite, "job after reset");
endtask

// ----------------------------------------------------------------------------
// code_wrap
// ----------------------------------------------------------------------------
task automatic test_code_wrap();
  pa_tb_code      code;
  pa_tb_job       job;
  pa_tb_satellite satellite;
  setup(500_000);
  code = pa_tb_code::random(4092, rng);
  code.set_secondary(32'h0000_0006, 4);
  host.load_code(0, code);

  // Hypotheses from 400 on lie past the code end, in the next period
  job            = new_job("wrap", 8'h61, 0, 4092, 8, 2);
  job.start_chip = 4092 - 200;
  job.sec_code   = 32'h0000_0006;
  job.sec_len_m1 = 3;
  job.sec_start  = 1;
  satellite      = place(job, code, 700.0, -1.0 * bin_width(job), 50.0, predict_start(job));
  host.submit_ok(job);
  wait_idle(450_000);
  check_reports(job_context(0), 1, 0, "wrapped window");
  check_found(job_context(0), 0, satellite, "wrapped window");
endtask

// ----------------------------------------------------------------------------
// doppler_edges
// ----------------------------------------------------------------------------
task automatic test_doppler_edges();
  pa_tb_code      code;
  pa_tb_code      middle_code;
  pa_tb_job       edge_job;
  pa_tb_job       middle_job;
  pa_tb_satellite edge_satellite;
  pa_tb_satellite middle_satellite;
  longint         start;
  setup(500_000);
  code        = pa_tb_code::random(4092, rng);
  middle_code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);
  host.load_code(1, middle_code);

  // P = 9 leaves seven zeros in the FFT, and the residual sits on bin 8
  edge_job = new_job("edge", 8'h71, 0, 4092, 9, 1);
  middle_job = new_job("middle", 8'h72, 1, 4092, 8, 1);
  start = predict_start(edge_job, START_LEAD + 30);
  edge_satellite = place(edge_job, code, 100.0, 8.0 * bin_width(edge_job), 54.0, start);
  middle_satellite =
      place(middle_job, middle_code, 900.0, 2.5 * bin_width(middle_job), 53.0, start + 4 * 8184 + 4);
  host.submit_ok(edge_job);
  host.submit_ok(middle_job);
  wait_idle(450_000);
  check_reports(job_context(0), 1, 0, "bin 8");
  check_reports(job_context(1), 1, 0, "between bins");
  check_found(job_context(0), 0, edge_satellite, "bin 8");
  check_found(job_context(1), 0, middle_satellite, "between bins");
endtask

// ----------------------------------------------------------------------------
// tiered_code
// ----------------------------------------------------------------------------
task automatic test_tiered_code();
  pa_tb_code      code;
  pa_tb_job       job;
  pa_tb_satellite satellite;
  setup(650_000);
  code = pa_tb_code::tiered(4092, 25, rng);
  host.load_code(0, code);

  // A 25-chip secondary on a 4,092-chip primary. The offset puts a period
  // boundary inside every interval of every hypothesis.
  job            = new_job("tiered", 8'h81, 0, 4092, 8, 3);
  job.start_chip = 1000;
  job.sec_len_m1 = 24;
  job.sec_start  = 7;
  for (int s = 0; s < 25; s++) job.sec_code[s] = code.secondary[s];
  satellite = place(job, code, 333.0, 0.0, 48.0, predict_start(job));
  host.submit_ok(job);
  wait_idle(600_000);
  check_reports(job_context(0), 1, 0, "tiered code");
  check_found(job_context(0), 0, satellite, "tiered code");
endtask

// ----------------------------------------------------------------------------
// boc_direct
// ----------------------------------------------------------------------------
task automatic test_boc_direct();
  pa_tb_code      code;
  pa_tb_job       job;
  pa_tb_satellite satellite;
  bit             accepted;
  int             error_code;
  int             one_tap    [] = new[1];
  setup(500_000);
  code = pa_tb_code::random(1364, rng);
  host.load_code(0, code);
  one_tap[0] = 8;
  host.load_taps(0, 1, one_tap);

  // 1,364 chips at six samples a chip fill an interval of 8,184 samples
  job           = new_job("direct BOC", 8'h91, 0, 1364, 8, 2);
  job.mode      = MODE_BOC_DIR;
  job.excl      = 3;
  job.tap_bank  = 1;
  job.out_shift = 6;
  if (!BOC_DIRECT_EN) begin
    host.submit(job, accepted, error_code);
    pa_tb_log::check(!accepted && error_code == ERR_ABSENT, $sformatf(
                     "direct BOC job: accepted %0d code %0d", accepted, error_code));
    return;
  end
  satellite = place(job, code, 500.0, 1.0 * bin_width(job), 50.0, predict_start(job));
  host.submit_ok(job);
  wait_idle(450_000);
  check_reports(job_context(0), 1, 0, "direct BOC");
  check_found(job_context(0), 0, satellite, "direct BOC");
  begin
    pa_tb_job_context found = job_context(0);
    if (found != null && found.results.size() > 0) begin
      pa_tb_pass_result result = found.results[0];
      int               main = result.hyp[0];
      int               side = 0;
      for (int b = 0; b < NUM_BINS; b++) begin
        if (main >= 3 && result.cells[(main-3)*NUM_BINS+b] > side)
          side = result.cells[(main-3)*NUM_BINS+b];
        if (main <= 1020 && result.cells[(main+3)*NUM_BINS+b] > side)
          side = result.cells[(main+3)*NUM_BINS+b];
      end
      pa_tb_log::info($sformatf("direct BOC side peak %0d against main %0d", side, result.value[0]
                      ));
      for (int p = 1; p < result.npeaks; p++)
      pa_tb_log::check(
          result.hyp[p] > main + 3 || result.hyp[p] < main - 3, $sformatf(
          "peak %0d at h %0d inside the exclusion zone of h %0d", p, result.hyp[p], main));
    end
  end
endtask

// ----------------------------------------------------------------------------
// blanking
// ----------------------------------------------------------------------------
task automatic test_blanking();
  pa_tb_code             code;
  pa_tb_job              job;
  pa_tb_satellite        satellite;
  pa_tb_burst            burst;
  longint                start;
  longint                count_from;
  longint                count_to;
  bit             [31:0] value;
  int                    interval = 4 * 8184;
  setup(800_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);
  host.blank_config(0, 1, 14, 16);

  // A burst across the end of partial 0, and one that covers interval 1
  job       = new_job("blanking", 8'hA1, 0, 4092, 8, 3);
  start     = predict_start(job);
  satellite = place(job, code, 260.0, 0.0, 50.0, start);
  burst     = new(0, start + 4 * 1022 - 150, 300, 12.0);
  plant.add_burst(burst);
  burst = new(0, start + interval - 400, interval + 800, 12.0);
  plant.add_burst(burst);
  host.submit_ok(job);
  wait_idle(750_000);
  check_reports(job_context(0), 1, 0, "blanking");
  if (BLANKING_EN) check_found(job_context(0), 0, satellite, "blanking");
  begin
    pa_tb_job_context found = job_context(0);
    if (found != null && found.results.size() > 0 && BLANKING_EN)
      pa_tb_log::check(found.results[0].blanked > interval, $sformatf(
                       "only %0d samples blanked", found.results[0].blanked));
  end

  // BLANK_COUNT counts from reset
  count_from = streams[0].size();
  host.read_ok(REG_PORT_BASE + PORT_BLANK_COUNT, value);
  count_to = streams[0].size();
  if (BLANKING_EN) begin
    longint low = blankers[0].count_between(-1, count_from - 3);
    longint high = blankers[0].count_between(-1, count_to - 1);
    pa_tb_log::check(value >= low && value <= high, $sformatf(
                     "BLANK_COUNT %0d, model %0d to %0d", value, low, high));
  end else begin
    pa_tb_log::check(value == 0, $sformatf("BLANK_COUNT %0d without blanking", value));
  end
endtask

// ----------------------------------------------------------------------------
// second_port
// ----------------------------------------------------------------------------
task automatic test_second_port();
  pa_tb_code      code;
  pa_tb_job       job;
  pa_tb_satellite satellite;
  bit             accepted;
  int             error_code;
  setup(500_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(1, code);

  job      = new_job("port 1", 8'hB1, 1, 4092, 8, 2);
  job.port = 1;
  if (!PORT1_EN) begin
    host.submit(job, accepted, error_code);
    pa_tb_log::check(!accepted && error_code == ERR_ABSENT, $sformatf(
                     "port 1 job: accepted %0d code %0d", accepted, error_code));
    return;
  end
  satellite = place(job, code, 800.0, -4.0 * bin_width(job), 50.0, predict_start(job));
  void'(place(new_job("decoy", 0, 1, 4092, 8, 2), code, 100.0, 0.0, 55.0, predict_start(job)));
  host.submit_ok(job);
  wait_idle(450_000);
  check_reports(job_context(0), 1, 0, "port 1");
  check_found(job_context(0), 0, satellite, "port 1");
endtask

// ----------------------------------------------------------------------------
// strong_signal
// ----------------------------------------------------------------------------
task automatic test_strong_signal();
  pa_tb_code      code;
  pa_tb_job       job;
  pa_tb_job       saturating;
  pa_tb_satellite satellite;
  setup(700_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);

  // A 62 dB-Hz satellite and no dump shift clip the partial dumps, which
  // flattens the peak over two hypotheses. The second job has one interval
  // and no magnitude shift, so only the magnitude clamp can set NC_SAT.
  job                  = new_job("strong", 8'hC1, 0, 4092, 8, 1);
  job.dump_shift       = 0;
  job.mag_shift        = 8;
  saturating           = new_job("saturating", 8'hC2, 0, 4092, 8, 1);
  saturating.mag_shift = 0;
  satellite            = place(job, code, 77.0, 1.0 * bin_width(job), 62.0, predict_start(job));
  host.submit_ok(job);
  host.submit_ok(saturating);
  wait_idle(650_000);
  check_reports(job_context(0), 1, 0, "strong satellite");
  check_reports(job_context(1), 1, 0, "saturating cells");
  check_found(job_context(0), 0, satellite, "strong satellite", 2.0);
  begin
    pa_tb_job_context found = job_context(0);
    if (found != null && found.reports.size() > 0)
      pa_tb_log::check(found.reports[0].dump_clip, "DUMP_CLIP is not set for a clipping dump");
    found = job_context(1);
    if (found != null && found.results.size() > 0)
      pa_tb_log::check(found.results[0].nc_sat, "the model sets no NC_SAT for saturating cells");
  end
endtask

// ----------------------------------------------------------------------------
// abort_burst
// ----------------------------------------------------------------------------
// Four queued jobs are each aborted as soon as they start, all while the FFT
// of the job before them runs.
task automatic test_abort_burst();
  pa_tb_code             code;
  pa_tb_job              job;
  pa_tb_satellite        satellite;
  bit             [31:0] status;
  bit                    accepted;
  longint                deadline;
  longint                first_abort = 0;
  setup(600_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);
  job       = new_job("first", 8'hD0, 0, 4092, 8, 1);
  satellite = place(job, code, 432.0, 0.0, 52.0, predict_start(job));
  host.submit_ok(job);
  wait_running(5000);
  for (int q = 1; q <= 4; q++)
    host.submit_ok(new_job($sformatf("aborted %0d", q), 8'hD0 + q, 0, 4092, 8, 1));

  for (int q = 1; q <= 4; q++) begin
    deadline = cycle + 400_000;
    do begin
      read_status(status);
      if (cycle > deadline) break;
    end while (!(status[8] && status[11:9] == q));
    host.abort(q, 0, accepted);
    pa_tb_log::check(accepted, $sformatf("ABORT of job %0d refused", q));
    if (q == 1) first_abort = cycle;
  end
  pa_tb_log::info($sformatf("four aborts within %0d cycles", cycle - first_abort));
  pa_tb_log::check(cycle - first_abort < 16384, "the aborts did not fall inside one FFT run");
  wait_idle(100_000);
  check_reports(job_context(0), 1, 0, "first job");
  check_found(job_context(0), 0, satellite, "first job");
  for (int q = 1; q <= 4; q++) check_reports(job_context(q), 0, 1, $sformatf("aborted job %0d", q));
endtask

// ----------------------------------------------------------------------------
// first_pass_held
// ----------------------------------------------------------------------------
// Eight reports fill the FIFO, so the queued job cannot start until the host
// pops. Its pass 0 must still start at n = 0 with the tiered code in phase.
task automatic test_first_pass_held();
  pa_tb_code      code_a;
  pa_tb_code      code_b;
  pa_tb_job       job_a;
  pa_tb_job       job_b;
  pa_tb_satellite satellite;
  int             interval = 4092 * 2 * 20;
  longint         release_cycle;
  setup(2_100_000);
  code_a = pa_tb_code::random(4092, rng);
  code_b = pa_tb_code::tiered(4092, 25, rng);
  host.load_code(0, code_a);
  host.load_code(1, code_b);
  job_a               = new_job("filler", 8'hF1, 0, 4092, 8, 1);
  job_a.code_steps_m1 = 7;
  job_b               = new_job("held start", 8'hF2, 1, 4092, 8, 2);
  job_b.sec_len_m1    = 24;
  job_b.sec_start     = 11;
  job_b.start_chip    = 2000;
  for (int s = 0; s < 25; s++) job_b.sec_code[s] = code_b.secondary[s];
  host.reader_hold = 1;
  host.submit_ok(job_a);
  host.submit_ok(job_b);
  release_cycle = cycle + 9 * interval + interval / 2;
  wait_cycles(release_cycle - cycle);
  satellite = place(job_b, code_b, 600.0, 0.0, 51.0, predict_start(job_b, 60));
  host.reader_hold = 0;
  wait_idle(600_000);
  check_reports(job_context(0), 8, 0, "filler job");
  check_reports(job_context(1), 1, 0, "held first pass");
  check_found(job_context(1), 0, satellite, "held first pass");
endtask

// ----------------------------------------------------------------------------
// sideband
// ----------------------------------------------------------------------------
// Side-band BOC(1,1) at the BPSK(10) rate: the subcarrier equals the chip
// rate, and the intervals alternate between the two lobes.
task automatic test_sideband();
  pa_tb_code      code;
  pa_tb_job       job;
  pa_tb_satellite satellite;
  setup(600_000);
  code = pa_tb_code::random(4092, rng);
  host.load_code(0, code);

  job      = new_job("side-band", 8'hE5, 0, 4092, 8, 2);
  job.mode = MODE_BOC_SIDE;
  job.lobe = 32'h2000_0000;
  satellite = place(job, code, 615.0, 1.0 * bin_width(job), 52.0, predict_start(job));
  satellite.boc = 1;
  host.submit_ok(job);
  wait_idle(550_000);
  check_reports(job_context(0), 1, 0, "side-band");
  check_found(job_context(0), 0, satellite, "side-band");
endtask
