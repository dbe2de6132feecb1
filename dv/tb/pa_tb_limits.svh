// ============================================================================
// pa_tb_limits.svh : reset edges and short partials at top level
// ============================================================================

// ----------------------------------------------------------------------------
// reset_held_access
// ----------------------------------------------------------------------------
// The host keeps a transfer up until pready while rst_n falls under it. The
// reset starts `access_cycles` cycles into the access phase and lasts
// `reset_cycles` cycles.
task automatic transfer_over_reset(input bit write, input bit [ADDR_W-1:0] address,
                                   input bit [31:0] data, input int access_cycles,
                                   input int reset_cycles, output bit [31:0] value,
                                   output bit error, output int in_reset);
  int completed_before = host.completed_in_reset;
  fork
    begin
      if (write) host.write(address, data, error);
      else host.read(address, value, error);
    end
    begin
      wait (bus.psel === 1'b1);
      repeat (1 + access_cycles) @(negedge clk);
      rst_n = 1'b0;
      repeat (reset_cycles) @(negedge clk);
      rst_n = 1'b1;
    end
  join
  in_reset = host.completed_in_reset - completed_before;
  pa_tb_log::check(in_reset == 0, $sformatf(
                   "APB %s of %h completed with rst_n low in a reset of %0d cycles",
                   write ? "write" : "read", address, reset_cycles));
  pa_tb_log::check(!error, $sformatf("APB %s of %h held across a reset returned pslverr",
                                     write ? "write" : "read", address));
endtask

task automatic test_reset_held_access();
  localparam int CODE_LENGTH = 64;
  pa_tb_code code;
  setup(1_000_000);
  code = pa_tb_code::random(CODE_LENGTH, rng);
  host.load_code(0, code);

  // ---- Code writes ----
  for (int reset_cycles = 1; reset_cycles <= 4; reset_cycles++) begin
    int              word = reset_cycles % 2;
    bit [ADDR_W-1:0] address = REG_CODE_BASE + 4 * word;
    bit [      31:0] data = ~code.buffer_word(word) ^ (32'h1 << reset_cycles);
    bit [      31:0] ignored;
    bit              error;
    int              in_reset;
    pa_tb_job        job;

    host.stop_reader();
    transfer_over_reset(1'b1, address, data, 0, reset_cycles, ignored, error, in_reset);
    after_reset();
    pa_tb_log::info($sformatf("CODE0 word %0d written across a reset of %0d cycles, %0d completed with rst_n low",
                              word, reset_cycles, in_reset));
    host.reader_on = 1;
    load_default_taps();

    // A job whose code covers the word, checked against the model
    job = new_job($sformatf("after a reset of %0d", reset_cycles), 8'hD0 + reset_cycles, 0,
                  CODE_LENGTH, 8, 1);
    host.submit_ok(job);
    wait_idle(200_000);
    check_reports(job_context(0), 1, 0, job.name);
  end

  // ---- Reads ----
  // A read has one wait state. The reset starts in its second access cycle,
  // so the read completes after the reset and returns the reset value.
  for (int reset_cycles = 1; reset_cycles <= 4; reset_cycles++) begin
    bit [31:0] value;
    bit        error;
    int        in_reset;
    host.write_ok(REG_IRQ_ENABLE, 32'h5);
    host.stop_reader();
    transfer_over_reset(1'b0, REG_IRQ_ENABLE, 32'h0, 1, reset_cycles, value, error, in_reset);
    after_reset();
    pa_tb_log::info($sformatf("IRQ_ENABLE read across a reset of %0d cycles returns %h",
                              reset_cycles, value));
    pa_tb_log::check(in_reset != 0 || value == 0, $sformatf(
                     "IRQ_ENABLE read after a reset of %0d cycles returns %h", reset_cycles,
                     value));
    host.read_ok(REG_IRQ_ENABLE, value);
    pa_tb_log::check(value == 0, $sformatf("IRQ_ENABLE reads %h after a reset of %0d cycles",
                                           value, reset_cycles));
    host.reader_on = 1;
  end
  check_idle_status("after the reads");
endtask

// ----------------------------------------------------------------------------
// Short partials at the highest resampled rates
// ----------------------------------------------------------------------------
localparam bit [31:0] RATE_LIMIT_WORD = 32'h4100_0000;
localparam bit [31:0] CDOPP_LIMIT_WORD = 32'h0010_0000;

// BPSK(10) job of 16 partials on port 0 with one tap of 1 in bank 1. The
// dumps are not shifted, so that a partial of two samples still leaves most
// cells above zero.
function automatic pa_tb_job short_partial_job(string name, int tag, int code_len, int intervals,
                                               int code_steps, bit [31:0] cdopp);
  pa_tb_job job = new_job(name, tag, 0, code_len, 16, intervals);
  job.tap_bank      = 1;
  job.out_shift     = 4;
  job.dump_shift    = 0;
  job.mag_shift     = 2;
  job.rate          = RATE_LIMIT_WORD;
  job.cdopp_start   = cdopp;
  job.code_steps_m1 = code_steps - 1;
  return job;
endfunction

task automatic load_unit_tap();
  int unit_tap[] = new[1];
  unit_tap[0] = 1;
  host.load_taps(0, 1, unit_tap);
endtask

// One job with partials of N_I / 16 samples, whose report is checked cell by
// cell against the model
task automatic run_short_partials(input int code_len);
  pa_tb_code code;
  pa_tb_job  job;
  setup(400_000);
  code = pa_tb_code::random(code_len, rng);
  host.load_code(0, code);
  load_unit_tap();
  job = short_partial_job($sformatf("L %0d", code_len), 8'h61, code_len, 1, 1, 32'h0);
  pa_tb_log::info($sformatf("%0d samples in 16 partials, one every %.2f cycles",
                            job.interval_length(), ADC_RATE / job.sample_rate(0) * 5.0));
  host.submit_ok(job);
  wait_idle(300_000);
  check_reports(job_context(0), 1, 0, job.name);
  check_idle_status("after the job");
endtask

task automatic test_partials_two();
  run_short_partials(16);
endtask

task automatic test_partials_two_half();
  run_short_partials(20);
endtask

task automatic test_partials_four();
  run_short_partials(32);
endtask

// Partials of one sample need N_I below 32, which the code length range
// refuses
task automatic test_partials_one();
  pa_tb_job job;
  setup(100_000);
  load_unit_tap();
  job = short_partial_job("L 15", 8'h62, MIN_CODE_LEN - 1, 1, 1, 32'h0);
  host.stage(job);
  host.expect_refusal(1'b1, REG_CMD, 32'h1 << CMD_SUBMIT, ERR_RANGE, "submit with L 15");
  job.npart = MAX_PARTIALS + 1;
  job.code_len = MIN_CODE_LEN;
  host.stage(job);
  host.expect_refusal(1'b1, REG_CMD, 32'h1 << CMD_SUBMIT, ERR_RANGE, "submit with P 17");
  check_idle_status("after the refusals");
endtask

// Sixteen passes of 16 intervals with four samples a partial, one every 19.63
// cycles, then a job of normal length on the same port
task automatic test_partials_sustained();
  pa_tb_code        code_short;
  pa_tb_code        code_long;
  pa_tb_job         sustained;
  pa_tb_job         after;
  setup(1_500_000);
  code_short = pa_tb_code::random(32, rng);
  code_long  = pa_tb_code::random(4092, rng);
  host.load_code(0, code_short);
  host.load_code(1, code_long);
  load_unit_tap();

  sustained = short_partial_job("sustained", 8'h63, 32, 16, 16, CDOPP_LIMIT_WORD);
  pa_tb_log::info($sformatf("one sample every %.3f cycles",
                            ADC_RATE / sustained.sample_rate(0) * 5.0));
  after = new_job("after", 8'h64, 1, 4092, 8, 1);
  host.submit_ok(sustained);
  host.submit_ok(after);
  wait_idle(1_300_000);

  check_reports(job_context(0), 16, 0, "sustained job");
  check_reports(job_context(1), 1, 0, "job after it");
  pa_tb_log::info($sformatf("%0d overrun reports", scoreboard.overruns));
endtask

// ----------------------------------------------------------------------------
// fft_row_at_last_read
// ----------------------------------------------------------------------------
// Sixteen passes of two intervals with five samples a partial. The passes
// overrun, and a dump row of a later pass meets the FFT's last read of the
// interval that it is reading. Reports are popped as they arrive.
task automatic test_fft_row_at_last_read();
  pa_tb_code code;
  pa_tb_job  job;
  int        rows_before;
  setup(600_000);
  code = pa_tb_code::random(40, rng);
  host.load_code(0, code);
  load_unit_tap();
  rows_before = pa_tb_probes::rows_at_last_read;
  job = short_partial_job("L 40", 8'h65, 40, 2, 16, CDOPP_LIMIT_WORD);
  host.submit_ok(job);
  wait_idle(500_000);
  check_reports(job_context(0), 16, 0, job.name);
  pa_tb_log::info($sformatf("%0d overrun reports, %0d intervals read to the end, %0d rows at a last read",
                            scoreboard.overruns, pa_tb_probes::last_reads,
                            pa_tb_probes::rows_at_last_read - rows_before));
  pa_tb_log::check(pa_tb_probes::rows_at_last_read > rows_before,
                   "no dump row arrived in the cycle of an FFT's last read");
endtask
