// ============================================================================
// pa_trk_tb_tests_regs.svh : register, refusal and state tests
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Polls a state mask deadline the channel shows the state
task automatic wait_state(input int channel, input int state, input longint limit);
  bit              [47:0] mask;
  longint                 deadline = cycle + limit;
  pa_trk_chstate_e        name = pa_trk_chstate_e'(state);
  forever begin
    host.read_pair(REG_IDLE + 8 * state, mask);
    if (mask[channel] || cycle >= deadline) break;
    wait_cycles(16);
  end
  if (!mask[channel])
    pa_tb_log::error($sformatf("channel %0d not %s after %0d cycles", channel, name.name(), limit));
endtask

// A legal C/A configuration that starts `lead` samples ahead
function automatic pa_trk_tb_config legal_config(int port, longint lead);
  pa_trk_tb_config cfg = new();
  cfg.port            = port;
  cfg.data_en         = 1;
  cfg.code_len        = 1023;
  cfg.n               = 1;
  cfg.shift           = 4;
  cfg.tag             = 3;
  cfg.start_sample    = 32'(block_ahead(2) + lead);
  cfg.code_rate       = 32'h0040_0000;
  cfg.carr_word       = 32'h0001_0000;
  cfg.comp[0].family  = FAMILY_CA;
  cfg.comp[0].init_a  = 'h3FF;
  cfg.comp[0].init_b  = pa_trk_tb_host::ca_init_b(1);
  cfg.comp[0].spacing = 'h8000;
  return cfg;
endfunction

task automatic expect_error(input bit [ADDR_W-1:0] address, input bit [31:0] data,
                            input pa_trk_error_e code, input string what);
  host.expect_refusal(1, address, data, code, what);
endtask

task automatic expect_start_refusal(input int channel, input pa_trk_tb_config cfg,
                                    input pa_trk_error_e code, input string what);
  host.configure(channel, cfg);
  expect_error(REG_START, channel, code, what);
endtask

// Starts a channel far ahead, stops it and waits for IDLE
task automatic start_and_release(input int channel, input pa_trk_tb_config cfg, input string what);
  bit accepted;
  int code;
  host.configure(channel, cfg);
  host.command(REG_START, channel, accepted, code);
  if (!accepted) begin
    pa_tb_log::error($sformatf("%s: START refused with %0d", what, code));
    return;
  end
  host.stop_ok(channel);
  wait_state(channel, CH_IDLE, 4000);
endtask

task automatic check_irq_pin(input string what);
  bit [31:0] status;
  bit [31:0] enable;
  host.read_ok(REG_IRQ_STATUS, status);
  host.read_ok(REG_IRQ_ENABLE, enable);
  @(posedge clk);
  if (irq !== |(status[4:0] & enable[4:0]))
    pa_tb_log::error(
        $sformatf("%s: irq is %b with IRQ_STATUS %h and IRQ_ENABLE %h", what, irq, status, enable));
endtask

// ----------------------------------------------------------------------------
// regs: identity, reset values, read-back, every refusal and the masks
// ----------------------------------------------------------------------------
task automatic test_regs();
  bit [31:0] value;
  bit [47:0] mask;
  pa_trk_tb_config cfg;
  pa_trk_tb_words words = new();
  longint stamp;
  pa_trk_tb_family setting;
  int unmapped[] = '{
      'h002C,
      'h003C,
      'h0070,
      'h007C,
      'h00C0,
      'h00FC,
      'h0140,
      'h0FFC,
      'h1C00,
      'h3FFC,
      'h8000,
      'hFFFC
  };
  bit [ADDR_W-1:0] read_only[8] = '{
      REG_ID,
      REG_STATUS,
      REG_SAMPLE_COUNT,
      REG_ERROR,
      REG_IDLE,
      REG_RUNNING + 4,
      REG_RECORD,
      REG_RECORD + 60
  };
  int lengths[4] = '{1022, 10231, 0, 16383};
  int intervals[3] = '{0, 33, 63};
  cycle_limit = 400_000;
  adc_enable  = 1;
  rst_n       = 1'b0;
  repeat (8) @(posedge clk);
  release_reset();
  host.reader_on = 0;

  // Identity and reset values, every one checked by the scoreboard
  host.read_ok(REG_ID, value);
  if (value != EXPECTED_ID) pa_tb_log::error($sformatf("ID reads %h", value));
  host.read_ok(REG_ID + 1, value);
  host.read_ok(REG_ID + 3, value);
  for (bit [ADDR_W-1:0] address = 0; address <= REG_ERROR; address += 4)
    host.read_ok(address, value);
  for (bit [ADDR_W-1:0] address = REG_STAGE_CARR; address <= REG_STAGE_CTRL; address += 4)
    host.read_ok(address, value);
  host.read_masks();
  host.read_lost(mask);
  if (mask != 0) pa_tb_log::error($sformatf("LOST reads %h after reset", mask));
  for (int w = 0; w < 2 * NUM_FAMILIES; w++) host.read_ok(REG_FAMILY + 4 * w, value);
  for (int w = 0; w < RECORD_WORDS; w++) begin
    host.read_ok(REG_RECORD + 4 * w, value);
    if (value != 0) pa_tb_log::error($sformatf("RECORD word %0d reads %h while empty", w, value));
  end
  for (int w = 0; w < NUM_CHANNELS * CFG_WORDS; w++) host.read_ok(REG_CHANNEL + 4 * w, value);
  check_irq_pin("after reset");

  // Read-back of every writable register
  host.write_ok(REG_THRESHOLD, 32'hFFFF_FFFF);
  host.write_ok(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  host.write_ok(REG_STAGE_CARR, 32'h89AB_CDEF);
  host.write_ok(REG_STAGE_RATE, 32'hFEDC_BA98);
  host.write_ok(REG_STAGE_CTRL, 32'hFFFF_FFFF);
  for (bit [ADDR_W-1:0] address = REG_THRESHOLD; address <= REG_IRQ_ENABLE; address += 4)
    host.read_ok(address, value);
  for (bit [ADDR_W-1:0] address = REG_STAGE_CARR; address <= REG_STAGE_CTRL; address += 4)
    host.read_ok(address, value);
  for (int w = 0; w < 2 * NUM_FAMILIES; w++) host.write_ok(REG_FAMILY + 4 * w, rng.bits32());
  for (int w = 0; w < 2 * NUM_FAMILIES; w++) host.read_ok(REG_FAMILY + 4 * w, value);
  for (int c = 0; c < NUM_CHANNELS; c += 13) begin
    for (int w = 0; w < CFG_WORDS; w++)
    host.write_ok(REG_CHANNEL + CHANNEL_STRIDE * c + 4 * w, rng.bits32());
    for (int w = 0; w < CFG_WORDS; w++)
    host.read_ok(REG_CHANNEL + CHANNEL_STRIDE * c + 4 * w, value);
  end
  for (int w = 0; w < CODE_WORDS; w += 511) begin
    host.write_ok(REG_CODE + 4 * w, rng.bits32());
    host.read_ok(REG_CODE + 4 * w, value);
  end
  host.write_ok(REG_CODE + 4 * (CODE_WORDS - 1) + 2, 32'h1234_5678);
  host.read_ok(REG_CODE + 4 * (CODE_WORDS - 1), value);

  // Writes to read-only registers are ignored, reads of commands give zero
  foreach (read_only[i]) begin
    host.write_ok(read_only[i], 32'hFFFF_FFFF);
    host.read_ok(read_only[i], value);
  end
  for (bit [ADDR_W-1:0] address = REG_START; address <= REG_POP; address += 4)
    host.read_ok(address, value);

  // ADDRESS
  foreach (unmapped[i]) begin
    host.expect_refusal(0, unmapped[i], 0, ERR_ADDRESS, $sformatf("read of %h", unmapped[i]));
    host.expect_refusal(1, unmapped[i], 32'h1, ERR_ADDRESS, $sformatf("write of %h", unmapped[i]));
  end
  host.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_ERROR]) pa_tb_log::error("IRQ_STATUS.ERROR clear after refusals");
  check_irq_pin("error raised");
  host.write_ok(REG_IRQ_STATUS, 32'h1F);
  check_irq_pin("error cleared");

  // CHANNEL, with the bits above 5:0 ignored
  expect_error(REG_START, 48, ERR_CHANNEL, "START of channel 48");
  expect_error(REG_STOP, 63, ERR_CHANNEL, "STOP of channel 63");
  expect_error(REG_COMMIT, 50, ERR_CHANNEL, "COMMIT to channel 50");
  expect_error(REG_STOP, 32'hFFFF_FF05, ERR_STATE, "STOP of channel 5 with high bits");

  // EMPTY
  expect_error(REG_POP, 0, ERR_EMPTY, "POP of an empty FIFO");

  // STATE of commands on an IDLE channel, checked before RANGE
  host.write_ok(REG_STAGE_CTRL, 0);
  expect_error(REG_STOP, 7, ERR_STATE, "STOP of an IDLE channel");
  expect_error(REG_COMMIT, 7, ERR_STATE, "COMMIT to an IDLE channel with N 0");

  // Families are needed by the CONFIG checks
  host.load_families();
  setting = new(0, 'h0204, 'h03A6, 0);
  host.write_family(5, setting);
  setting = new(15, 'h0204, 'h03A6, 0);
  host.write_family(6, setting);

  // CONFIG, one illegal field at a time
  cfg = legal_config(0, 100000);
  cfg.data_en = 0;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with no component");
  cfg = legal_config(0, 100000);
  cfg.combine = 1;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START combining without the pilot");
  cfg.data_en  = 0;
  cfg.pilot_en = 1;
  cfg.comp[1]  = cfg.comp[0];
  expect_start_refusal(1, cfg, ERR_CONFIG, "START combining without the data component");
  foreach (lengths[i]) begin
    cfg = legal_config(0, 100000);
    cfg.code_len = lengths[i];
    expect_start_refusal(1, cfg, ERR_CONFIG, $sformatf("START with L %0d", lengths[i]));
  end
  foreach (intervals[i]) begin
    cfg   = legal_config(0, 100000);
    cfg.n = intervals[i];
    expect_start_refusal(1, cfg, ERR_CONFIG, $sformatf("START with N %0d", intervals[i]));
  end
  cfg = legal_config(0, 100000);
  cfg.code_rate = 32'h8000_0000;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with code rate 0x8000_0000");
  cfg.code_rate = 32'hFFFF_FFFF;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with code rate 0xFFFF_FFFF");
  cfg = legal_config(0, 100000);
  cfg.comp[0].spacing = 'h8001;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with spacing 0x8001");
  cfg = legal_config(0, 100000);
  cfg.comp[0].sec_len = 129;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with SEC_LEN 129");
  cfg = legal_config(0, 100000);
  cfg.comp[0].sec_len = 20;
  cfg.comp[0].sec_start = 20;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with SEC_START 20 of 20");
  cfg = legal_config(0, 100000);
  cfg.comp[0].family = 5;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with a family of 0 stages");
  cfg.comp[0].family = 6;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with a family of 15 stages");
  cfg = legal_config(0, 100000);
  cfg.pilot_en = 1;
  cfg.comp[1].family = 6;
  cfg.comp[1].spacing = 'h8000;
  expect_start_refusal(1, cfg, ERR_CONFIG, "START with a pilot of 15 stages");

  // Limits that are legal, and illegal fields of a disabled component
  cfg = legal_config(1, 100000);
  cfg.code_len = 10230;
  cfg.n = 32;
  cfg.code_rate = 32'h7FFF_FFFF;
  cfg.comp[0].sec_len = 128;
  cfg.comp[0].sec_start = 127;
  cfg.comp[1].spacing = 'hFFFF;
  cfg.comp[1].sec_len = 255;
  cfg.comp[1].family = 5;
  start_and_release(2, cfg, "START at the upper limits");
  cfg = legal_config(0, 100000);
  cfg.n = 1;
  cfg.code_rate = 0;
  cfg.comp[0].memory = 1;
  cfg.comp[0].family = 6;
  start_and_release(3, cfg, "START of a memory code with a bad family");

  // STATE, RANGE and BUSY around an ARMED channel
  cfg = legal_config(0, 200000);
  host.configure(9, cfg);
  host.start_ok(9);
  expect_error(REG_START, 9, ERR_STATE, "START of an ARMED channel");
  expect_error(REG_CHANNEL + CHANNEL_STRIDE * 9 + 4 * CFG_INTERVAL, 32'h2, ERR_STATE,
               "configuration write to an ARMED channel");
  expect_error(REG_FAMILY + 4, 32'hA, ERR_STATE, "family write with a channel ARMED");
  words.carr_word = 32'h0000_1234;
  words.code_rate = 32'h0040_0000;
  words.n         = 0;
  words.shift     = 2;
  words.tag       = 9;
  host.stage(words);
  expect_error(REG_COMMIT, 9, ERR_RANGE, "COMMIT with staged N 0");
  words.n = 33;
  host.stage(words);
  expect_error(REG_COMMIT, 9, ERR_RANGE, "COMMIT with staged N 33");
  words.n         = 2;
  words.code_rate = 32'h8000_0000;
  host.stage(words);
  expect_error(REG_COMMIT, 9, ERR_RANGE, "COMMIT with a staged code rate of 0x8000_0000");
  words.code_rate = 32'h0040_0000;
  host.stage(words);

  // A commit early in a block, a replacement in the same block, then BUSY.
  // Strobes come every seventh cycle from here, so that a block takes longer
  // to fill than the 1,300 cycles in which a STOP completes.
  adc_period = 7;
  wait_samples(block_ahead(1) + 4);
  stamp = samples.size() / BLOCK_PAIRS;
  host.command_ok(REG_COMMIT, 9);
  words.tag = 10;
  host.stage(words);
  host.command_ok(REG_COMMIT, 9);
  if (samples.size() / BLOCK_PAIRS != stamp)
    pa_tb_log::error("the two commits did not fall into one block");
  for (int ahead = 1; ahead <= 3; ahead++) begin
    wait_samples((stamp + ahead) * BLOCK_PAIRS + (ahead < 3 ? 4 : 224));
    if (ahead < 3)
      expect_error(REG_COMMIT, 9, ERR_BUSY, $sformatf("COMMIT %0d blocks later", ahead));
    else host.command_ok(REG_COMMIT, 9);
  end
  // STOPPING refuses a START, a STOP and configuration, then IDLE takes them
  host.stop_ok(9);
  expect_error(REG_START, 9, ERR_STATE, "START of a STOPPING channel");
  expect_error(REG_STOP, 9, ERR_STATE, "STOP of a STOPPING channel");
  expect_error(REG_COMMIT, 9, ERR_STATE, "COMMIT to a STOPPING channel");
  expect_error(REG_CHANNEL + CHANNEL_STRIDE * 9, 32'h2, ERR_STATE,
               "configuration write to a STOPPING channel");
  host.read_masks();
  wait_state(9, CH_IDLE, 4000);
  // The first COMMIT after a START is never BUSY, even two blocks after the
  // last one of the previous start. The configuration still starts far ahead.
  host.start_ok(9);
  host.command_ok(REG_COMMIT, 9);
  if (samples.size() / BLOCK_PAIRS - stamp - 3 != 2)
    pa_tb_log::error($sformatf(
                     "COMMIT after the restart fell %0d blocks after the previous one",
                     samples.size() / BLOCK_PAIRS - stamp - 3
                     ));
  adc_period = STROBE_CYCLES;
  for (bit [ADDR_W-1:0] address = REG_STAGE_CARR; address <= REG_STAGE_CTRL; address += 4)
    host.read_ok(address, value);
  host.stop_ok(9);
  wait_state(9, CH_IDLE, 4000);
  host.write_ok(REG_FAMILY + 4 * 11, 32'h0000_000A);

  // A start sample in the past goes to MISSED, which takes configuration
  // writes and a new START
  cfg = legal_config(1, 0);
  cfg.start_sample = 32'(samples.size());
  host.configure(20, cfg);
  host.start_ok(20);
  host.read_masks();
  wait_state(20, CH_MISSED, 4000);
  host.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_MISSED]) pa_tb_log::error("IRQ_STATUS.MISSED clear after a missed start");
  expect_error(REG_STOP, 20, ERR_STATE, "STOP of a MISSED channel");
  expect_error(REG_COMMIT, 20, ERR_STATE, "COMMIT to a MISSED channel");
  host.write_ok(REG_FAMILY + 4 * 13, 32'h0000_000C);
  cfg = legal_config(1, 500000);
  host.configure(20, cfg);
  host.start_ok(20);
  host.read_masks();
  host.stop_ok(20);
  wait_state(20, CH_IDLE, 4000);
  host.write_ok(REG_IRQ_STATUS, 32'h1F);
  check_irq_pin("all sources cleared");

  // RATE, from a strobe three cycles after an accepted one
  wait_cycles(3);
  adc_gaps.push_back(3);
  adc_gaps.push_back(7);
  wait_cycles(40);
  host.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_RATE]) pa_tb_log::error("IRQ_STATUS.RATE clear after a fast strobe");
  check_irq_pin("rate raised");
  host.read_ok(REG_SAMPLE_COUNT, value);
  host.read_masks();
endtask

// ----------------------------------------------------------------------------
// early_start: a START as soon as a channel is configured after reset, with
// the channel IDLE in the masks
// ----------------------------------------------------------------------------
task automatic test_early_start();
  pa_trk_tb_config        cfg;
  bit                     accepted;
  int                     code;
  longint                 first;
  bit              [47:0] mask_value;
  setup(200_000);
  first = cycle;
  cfg   = exact_config(0, 4, block_ahead(2) + EXACT_EPOCH, 1, 1);
  host.configure(13, cfg);
  host.read_pair(REG_IDLE, mask_value);
  host.command(REG_START, 13, accepted, code);
  pa_tb_log::info($sformatf(
                  "START %0d cycles after reset, configuration writes took %0d wait states",
                  host.last_done - first,
                  host.last_waits
                  ));
  if (!accepted) begin
    // Find when the START is first taken, for the report
    pa_tb_log::error($sformatf("START of an IDLE channel refused with %0d after reset", code));
    while (!accepted && cycle < first + 4000) begin
      wait_cycles(8);
      host.command(REG_START, 13, accepted, code);
    end
    pa_tb_log::info($sformatf("START first taken %0d cycles after reset", host.last_done - first));
  end
  wait_samples(samples.size() + 2000 + 2 * EXACT_EPOCH);
  finish_records();
endtask
