// ============================================================================
// pa_trk_tb_tests_resets.svh : one-cycle resets in each phase of a block
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
// All 48 channels on memory codes with secondary codes, started together at
// the first sample of a block, so that every lane of a slot fetches at each
// epoch boundary, with intervals of `n` epochs
task automatic start_all_channels(output longint start, input int n = 2);
  pa_trk_tb_config cfg;
  load_random_code(0, 2 * 32 * 32);
  load_random_code(1024, 8 * 32);
  start = block_ahead(70);
  cfg   = memory_pair_config(0, start, 0, 1024, 'h0800, 0);
  cfg.n = n;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    cfg.port = c % 2;
    cfg.tag  = c % 16;
    host.configure(c, cfg);
    host.start_ok(c);
  end
  if (samples.size() >= start - 2 * BLOCK_PAIRS)
    pa_tb_log::error("the starts came too late for the common start sample");
endtask

// rst_n low in cycle `at` alone, and an access whose setup phase is the
// first cycle after it. The record reader must be stopped.
task automatic one_cycle_reset(input longint at, input bit write, input bit [ADDR_W-1:0] address,
                               output bit [31:0] value);
  bit error;
  @(negedge clk);
  if (cycle > at) pa_tb_log::error($sformatf("reset for cycle %0d asked at cycle %0d", at, cycle));
  while (cycle < at) @(negedge clk);
  rst_n = 1'b0;
  @(posedge clk);
  adc_restart = 1;
  fork
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    if (write) host.write(address, 32'h0000_0042, error);
    else host.read(address, value, error);
  join
  host.reset_state();
  if (error) pa_tb_log::error($sformatf("access to %h in the first cycle after reset refused",
                                        address));
  if (!write && address == REG_SAMPLE_COUNT && value > 1)
    pa_tb_log::error($sformatf("SAMPLE_COUNT reads %0d just after reset", value));
endtask

// Channels running until `intervals` epochs after their start, the reads
// held over the last interval end, then the reader stopped with records
// waiting
task automatic run_then_hold(input longint start, input int intervals);
  host.reader_on = 1;
  wait_samples(start + intervals * QUARTER_EPOCH - 600);
  host.reader_hold = 1;
  wait_samples(start + intervals * QUARTER_EPOCH + 600);
  host.stop_reader();
  host.reader_hold = 0;
endtask

// Cycle of the last strobe of the block after the filling one
function automatic longint next_block_end();
  return strobe_cycle(block_ahead(1) + BLOCK_PAIRS - 1);
endfunction

// One cycle of reset `offset` cycles after the strobe of sample
// `last_sample`, the last of its block, with a write after it
task automatic reset_in_block(input longint last_sample, input int offset);
  bit [31:0] value;
  wait_samples(last_sample - 200);
  pa_tb_log::info($sformatf("reset %0d cycles after the last strobe of a block", offset));
  one_cycle_reset(strobe_cycle(last_sample) + offset, 1'b1, REG_THRESHOLD, value);
  host.read_ok(REG_THRESHOLD, value);
  if (value != 32'h42) pa_tb_log::error($sformatf("THRESHOLD reads %h", value));
  check_cleared();
endtask

// Every register that reset must clear, read after the reset
task automatic check_cleared();
  bit [31:0] value;
  host.read_masks();
  host.read_ok(REG_STATUS, value);
  if (value != 0) pa_tb_log::error($sformatf("STATUS reads %0d after reset", value));
  host.read_ok(REG_IRQ_STATUS, value);
  if (value != 0) pa_tb_log::error($sformatf("IRQ_STATUS reads %h after reset", value));
  host.load_families();
  host.reader_on = 1;
endtask

// ----------------------------------------------------------------------------
// reset_one_cycle: rst_n low for one cycle in the cycle after a block's last
// strobe, 200 to 1,040 cycles after it while the lanes fetch, and while a
// POP refills the RECORD window, each with an access in the first cycle
// after the reset and all 48 channels running
// ----------------------------------------------------------------------------
task automatic test_reset_one_cycle();
  longint    start;
  longint    last_strobe_cycle;
  longint    pop_done;
  bit [31:0] value;
  int        offset;
  int        refill;
  int        checked;
  setup(1_600_000);

  // The cycle after a block's last strobe, with a read after it
  start_all_channels(start);
  run_then_hold(start, 2);
  last_strobe_cycle = next_block_end();
  one_cycle_reset(last_strobe_cycle + 1, 1'b0, REG_SAMPLE_COUNT, value);
  check_cleared();

  // Inside the block's processing, with a write after it: at a random
  // cycle, and as every lane of slot 0, 1 or 2 fetches at the boundary of
  // epoch 3, which ends no interval
  for (int round = 0; round < 4; round++) begin
    longint last_sample;
    longint boundary;
    start_all_channels(start);
    run_then_hold(start, 2);
    boundary    = start + 3 * QUARTER_EPOCH;
    last_sample = block_ahead(1) + BLOCK_PAIRS - 1;
    offset      = rng.range(200, 1040);
    if (round > 0) begin
      last_sample = boundary / BLOCK_PAIRS * BLOCK_PAIRS + BLOCK_PAIRS - 1;
      offset = PROC_OFFSET + SLOT_CYCLES * (round - 1) + boundary % BLOCK_PAIRS + rng.range(2, 10);
    end
    reset_in_block(last_sample, offset);
  end

  // While a POP refills the RECORD window, with a RECORD read after it
  start_all_channels(start);
  run_then_hold(start, 2);
  host.read_ok(REG_STATUS, value);
  if (value[7:0] == 0) pa_tb_log::error("no record waiting for the POP");
  refill = rng.range(1, 4);
  host.write_ok(REG_POP, 0);
  pop_done = host.last_done - 1;
  one_cycle_reset(pop_done + refill, 1'b0, REG_RECORD, value);
  check_cleared();

  // Channels run again after the last reset
  checked = scoreboard.records_checked;
  start_all_channels(start);
  run_intervals(start, 2, 2 * QUARTER_EPOCH);
  if (scoreboard.records_checked - checked < 2 * NUM_CHANNELS)
    pa_tb_log::error($sformatf("only %0d records read after the last reset",
                               scoreboard.records_checked - checked));
endtask

// ----------------------------------------------------------------------------
// reset_dump_wait: rst_n low for one cycle while the dumps of an interval end
// wait for the combiner, with a write after it
// ----------------------------------------------------------------------------
task automatic test_reset_dump_wait();
  longint start;
  longint boundary;
  int     checked;
  setup(700_000);
  start_all_channels(start, 1);
  run_then_hold(start, 2);
  boundary = start + 3 * QUARTER_EPOCH;
  reset_in_block(boundary / BLOCK_PAIRS * BLOCK_PAIRS + BLOCK_PAIRS - 1,
                 PROC_OFFSET + boundary % BLOCK_PAIRS + rng.range(4, 30));
  checked = scoreboard.records_checked;
  start_all_channels(start);
  run_intervals(start, 2, 2 * QUARTER_EPOCH);
  if (scoreboard.records_checked - checked < 2 * NUM_CHANNELS)
    pa_tb_log::error($sformatf("only %0d records read after the reset",
                               scoreboard.records_checked - checked));
endtask
