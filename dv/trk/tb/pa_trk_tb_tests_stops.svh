// ============================================================================
// pa_trk_tb_tests_stops.svh : STOPs of channels whose start is missed
// ============================================================================

bit irq_quiet = 0;

// With only MISSED enabled, irq stays low until a start is missed
always @(posedge clk) begin
  if (irq_quiet && rst_n === 1'b1 && irq !== 1'b0)
    pa_tb_log::error($sformatf("cycle %0d: irq is %b with no missed start", cycle, irq));
end

function automatic pa_trk_tb_config missed_config(int port, bit [31:0] start);
  pa_trk_tb_config cfg = legal_config(port, 0);
  cfg.start_sample = start;
  return cfg;
endfunction

task automatic expect_mask(input int channel, input bit [ADDR_W-1:0] address, input string what);
  bit [47:0] mask;
  host.read_pair(address, mask);
  if (!mask[channel])
    pa_tb_log::error($sformatf("channel %0d: mask %h lacks its bit %s", channel, address, what));
endtask

// Polls until the channel reads IDLE. Until then it must read STOPPING, and
// it must never read MISSED. STOPPING is read first, so that a change
// between the reads still shows the channel in one of the two.
task automatic expect_stop_to_idle(input int channel, input longint limit);
  bit     [47:0] idle;
  bit     [47:0] stopping;
  bit     [47:0] missed;
  longint        deadline = cycle + limit;
  forever begin
    host.read_pair(REG_STOPPING, stopping);
    host.read_pair(REG_MISSED, missed);
    host.read_pair(REG_IDLE, idle);
    if (missed[channel])
      pa_tb_log::error($sformatf("channel %0d reads MISSED after its STOP", channel));
    if (!stopping[channel] && !idle[channel])
      pa_tb_log::error($sformatf("channel %0d reads neither STOPPING nor IDLE", channel));
    if (idle[channel]) break;
    if (cycle >= deadline) begin
      pa_tb_log::error($sformatf("channel %0d not IDLE after %0d cycles", channel, limit));
      break;
    end
    wait_cycles(16);
  end
endtask

task automatic expect_missed_status(input bit value, input string what);
  bit [31:0] status;
  host.read_ok(REG_IRQ_STATUS, status);
  if (status[IRQ_MISSED] != value)
    pa_tb_log::error($sformatf("%s: IRQ_STATUS.MISSED is %0d", what, status[IRQ_MISSED]));
  check_irq_pin(what);
endtask

// ----------------------------------------------------------------------------
// stop_missed: STOPs accepted before a missed start is detected. Channel 3
// starts at the last sample of block k + 1 and is stopped in block k,
// channel 12 starts exactly 2^31 samples after block k + 2 and is stopped
// in block k + 1, and channel 47 starts in block k and is stopped in the
// cycle after block k + 1 fills. Each must read STOPPING, then IDLE, and
// never MISSED, with no MISSED interrupt. Channel 3 then runs normally, and
// channel 20 misses a start with no STOP, which raises the interrupt.
// ----------------------------------------------------------------------------
task automatic test_stop_missed();
  longint block;
  longint counter;
  bit     accepted;
  setup(300_000);
  host.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_MISSED));
  irq_quiet = 1;

  // STOP in the block of the START
  block = samples.size() / BLOCK_PAIRS + 4;
  host.configure(3, missed_config(0, 32'(BLOCK_PAIRS * (block + 1) + BLOCK_PAIRS - 1)));
  host.configure(12, missed_config(1, 32'(BLOCK_PAIRS * (block + 2)) + 32'h8000_0000));
  host.configure(47, missed_config(0, 32'(BLOCK_PAIRS * block + 100)));
  wait_samples(BLOCK_PAIRS * block + 8);
  host.start_ok(3);
  host.start_ok(12);
  host.start_ok(47);
  host.stop_ok(3);
  counter = samples.count_before(host.last_done - 1);
  if (counter / BLOCK_PAIRS != block)
    pa_tb_log::error($sformatf("the STARTs and the STOP of channel 3 left block %0d", block));
  expect_mask(3, REG_STOPPING, "right after its STOP");
  host.read_masks();

  // STOP in block k + 1
  wait_samples(BLOCK_PAIRS * (block + 1) + 8);
  host.stop_ok(12);
  expect_mask(12, REG_STOPPING, "right after its STOP");

  // STOP in the first cycle of block k + 2. The specification lets the
  // channel go to MISSED anywhere in the processing of block k + 1, so a
  // refusal is allowed and then the channel must read MISSED.
  command_at_edge(REG_STOP, 47, block + 1, 1, accepted);
  if (accepted) begin
    expect_mask(47, REG_STOPPING, "right after its STOP");
  end else begin
    irq_quiet = 0;
    pa_tb_log::info("STOP of channel 47 refused, as its start was found missed first");
  end
  host.read_masks();

  expect_stop_to_idle(3, 4000);
  expect_stop_to_idle(12, 4000);
  if (accepted) expect_stop_to_idle(47, 4000);
  else wait_state(47, CH_MISSED, 4000);
  wait_samples(BLOCK_PAIRS * (block + 5));
  host.read_masks();
  expect_missed_status(!accepted, "after the stopped starts");
  if (!accepted) host.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_MISSED));
  irq_quiet = 1;

  // Channel 3 runs normally after its STOP
  exact_channel(3, 0, block_ahead(3) + EXACT_EPOCH + 40, 1, 6);
  wait_state(3, CH_RUNNING, 8000);
  wait_samples(block_ahead(0) + 2 * EXACT_EPOCH);
  expect_missed_status(0, "after the restart");
  if (scoreboard.records_checked == 0) pa_tb_log::error("no record of the restarted channel");

  // A missed start with no STOP raises the interrupt
  irq_quiet = 0;
  host.configure(20, missed_config(1, 32'(block_ahead(1) + BLOCK_PAIRS - 1)));
  host.start_ok(20);
  wait_state(20, CH_MISSED, 4000);
  wait_cycles(8);
  expect_missed_status(1, "after the missed start of channel 20");
  if (irq !== 1'b1) pa_tb_log::error("irq low after the missed start of channel 20");
  host.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_MISSED));
  expect_missed_status(0, "after clearing MISSED");
  finish_records();
endtask
