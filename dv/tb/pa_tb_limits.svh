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
