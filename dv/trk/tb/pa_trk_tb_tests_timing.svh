// ============================================================================
// pa_trk_tb_tests_timing.svh : commands at block edges, commits and stops
// ============================================================================

// ----------------------------------------------------------------------------
// Exact-rate channels
// ----------------------------------------------------------------------------
// Start sample whose first interval of `n` epochs ends at sample `last`,
// with a code fraction of zero
function automatic longint first_start(longint last, int code_len, int n, bit [31:0] rate);
  longint steps = ((longint'(n) * code_len << 32) + rate - 1) / rate;
  return last + 1 - steps;
endfunction

// Configuration of an exact-rate C/A channel whose first interval ends at
// sample `last`, with its satellite placed in the plant
function automatic pa_trk_tb_config exact_config(int port, int prn, longint last, int n, int tag);
  pa_trk_tb_signal signal = new(SIGNAL_CA, prn, port, real'(rng.range(-3000, 3000)), 50.0, rng);
  pa_trk_tb_config cfg;
  longint          start = first_start(last, 1023, n, EXACT_RATE);
  signal.chip_rate = real'(EXACT_RATE) / 4294967296.0 * ADC_RATE;
  cfg              = signal.channel_config(start, 0, 'h8000, n, 2, tag);
  cfg.code_rate    = EXACT_RATE;
  cfg.code_frac    = '0;
  plant.add_satellite(signal.make_satellite(start, 0, cfg.code_frac));
  return cfg;
endfunction

task automatic exact_channel(input int channel, input int port, input longint last, input int n,
                             input int tag);
  pa_trk_tb_config cfg = exact_config(port, channel % 32 + 1, last, n, tag);
  host.configure(channel, cfg);
  host.start_ok(channel);
endtask

function automatic pa_trk_tb_words random_words(int tag);
  pa_trk_tb_words words = new();
  words.carr_word = 32'(rng.range(-400000, 400000));
  words.code_rate = EXACT_RATE + 32'(rng.range(-2000, 2000));
  words.n         = rng.range(1, 2);
  words.shift     = rng.range(2, 3);
  words.tag       = tag;
  return words;
endfunction

// A command whose access phase ends the cycle of the last strobe of `block`
// (stamp `block`) or the cycle after it (stamp `block` + 1)
task automatic command_at_edge(input bit [ADDR_W-1:0] address, input int channel,
                               input longint block, input bit after, output bit accepted);
  longint target;
  longint counter;
  wait_samples(BLOCK_PAIRS * block + 200);
  target = strobe_cycle(BLOCK_PAIRS * block + BLOCK_PAIRS - 1) + after;
  while (cycle < target - 40) @(posedge clk);
  host.command_at(address, channel, target, accepted);
  counter = samples.count_before(host.last_done - 1);
  if (counter != BLOCK_PAIRS * block + BLOCK_PAIRS - 1 + after)
    pa_tb_log::error(
        $sformatf("command aimed at the edge of block %0d met sample counter %0d", block, counter));
endtask

// ----------------------------------------------------------------------------
// stamps: START, STOP and COMMIT in the last cycle before a block fills and
// in the first cycle after, on channels of every slot, with intervals that
// end on the first and on the last sample of a block
// ----------------------------------------------------------------------------
task automatic test_stamps();
  longint          first_block;
  bit              accepted;
  pa_trk_tb_config cfg;
  pa_trk_tb_words  words;
  int              commit_channel[4];
  int              stop_late     [4];
  int              stop_early    [4];
  int              start_in      [4];
  int              start_out     [4];
  setup(400_000);
  first_block = samples.size() / BLOCK_PAIRS + 30;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    commit_channel[s] = 4 * s + s;
    stop_late[s]      = 4 * (4 + s) + s;
    stop_early[s]     = 4 * (8 + s) + s;
    start_in[s]       = 4 * s + (s + 1) % 4;
    start_out[s]      = 4 * s + (s + 2) % 4;
  end

  // Commit channels end an interval on the last sample of their edge block,
  // stop channels on the first sample after theirs
  for (int s = 0; s < NUM_SLOTS; s++) begin
    exact_channel(commit_channel[s], s % 2, BLOCK_PAIRS * (first_block + 2 * s) + 255, 1, s);
    exact_channel(stop_late[s], s % 2, BLOCK_PAIRS * (first_block + 9 + 2 * s), 1, 4 + s);
    exact_channel(stop_early[s], (s + 1) % 2, BLOCK_PAIRS * (first_block + 10 + 2 * s), 1, 8 + s);
  end
  host.read_masks();

  // Commits stamped with the edge block apply at the interval that starts
  // on the next sample. Commits one cycle later apply an interval later.
  for (int s = 0; s < NUM_SLOTS; s++) begin
    words           = random_words(12 + s);
    words.code_rate = EXACT_RATE;
    words.n         = 1;
    host.stage(words);
    command_at_edge(REG_COMMIT, commit_channel[s], first_block + 2 * s, 0, accepted);
    if (!accepted)
      pa_tb_log::error($sformatf("edge COMMIT to channel %0d refused", commit_channel[s]));
  end

  // A STOP stamped with the block before an interval's last sample drops the
  // interval; one cycle later it keeps it
  for (int s = 0; s < NUM_SLOTS; s++) begin
    command_at_edge(REG_STOP, stop_late[s], first_block + 8 + 2 * s, 0, accepted);
    if (!accepted) pa_tb_log::error($sformatf("edge STOP of channel %0d refused", stop_late[s]));
    command_at_edge(REG_STOP, stop_early[s], first_block + 8 + 2 * s + 1, 1, accepted);
    if (!accepted) pa_tb_log::error($sformatf("edge STOP of channel %0d refused", stop_early[s]));
  end

  for (int s = 0; s < NUM_SLOTS; s++) begin
    words = random_words(0 + s);
    host.stage(words);
    command_at_edge(REG_COMMIT, commit_channel[s], first_block + 16 + 2 * s, 1, accepted);
    if (!accepted)
      pa_tb_log::error($sformatf("edge COMMIT to channel %0d refused", commit_channel[s]));
  end

  // A START stamped k with S at the first sample of block k + 2 runs. One
  // stamped k + 1 with S at the first sample of block k + 2 misses.
  for (int s = 0; s < NUM_SLOTS; s++) begin
    longint edge_block = first_block + 24 + 2 * s;
    cfg = exact_config(s % 2, 5 + s, BLOCK_PAIRS * (edge_block + 2) + EXACT_EPOCH - 1, 1, s);
    if (cfg.start_sample != BLOCK_PAIRS * (edge_block + 2))
      pa_tb_log::error($sformatf("start sample %0d off the block", cfg.start_sample));
    host.configure(start_in[s], cfg);
    cfg = exact_config(s % 2, 9 + s, BLOCK_PAIRS * (edge_block + 3) + EXACT_EPOCH - 1, 1, s);
    host.configure(start_out[s], cfg);
    command_at_edge(REG_START, start_in[s], edge_block, 0, accepted);
    if (!accepted) pa_tb_log::error($sformatf("edge START of channel %0d refused", start_in[s]));
    command_at_edge(REG_START, start_out[s], edge_block + 1, 1, accepted);
    if (!accepted) pa_tb_log::error($sformatf("edge START of channel %0d refused", start_out[s]));
  end
  for (int s = 0; s < NUM_SLOTS; s++) wait_state(start_out[s], CH_MISSED, 4000);
  host.read_masks();
  wait_samples(BLOCK_PAIRS * (first_block + 34) + 3 * EXACT_EPOCH);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// commits: a commit in the block of an interval boundary, two commits before
// one applies, replacement in one block, BUSY, RANGE and a commit to an ARMED
// channel
// ----------------------------------------------------------------------------
task automatic test_commits();
  longint         boundary;
  longint         block;
  pa_trk_tb_words words;
  bit             accepted;
  int             code;
  setup(600_000);

  // Channels 0 to 3 start an interval at sample 100 of block `block`
  block    = samples.size() / BLOCK_PAIRS + 30;
  boundary = BLOCK_PAIRS * block + 100;
  for (int c = 0; c < 4; c++) exact_channel(c * 13 % NUM_CHANNELS, c % 2, boundary - 1, 1, c);

  // Channel 0: stamped with the boundary's own block, so it misses it.
  // Channel 13: stamped one block earlier, so it applies there.
  words = random_words(5);
  wait_samples(BLOCK_PAIRS * (block - 1) + 10);
  host.commit_ok(13, words);
  wait_samples(boundary + 50);
  words   = random_words(6);
  words.n = 3;
  host.commit_ok(0, words);

  // Channel 26: two commits three blocks apart before its next interval start
  words = random_words(7);
  host.commit_ok(26, words);
  wait_samples(samples.size() + 3 * BLOCK_PAIRS);
  words = random_words(8);
  words.shift = 0;
  host.commit_ok(26, words);

  // Channel 13: the largest shifts, from its next interval on
  wait_samples(samples.size() + 3 * BLOCK_PAIRS);
  words = random_words(3);
  words.shift = 31;
  host.commit_ok(13, words);
  wait_samples(boundary + EXACT_EPOCH + BLOCK_PAIRS);
  words = random_words(4);
  words.shift = 29;
  host.commit_ok(13, words);

  // Channel 39: a commit replaced in the same block, then BUSY for two blocks
  wait_samples(BLOCK_PAIRS * (samples.size() / BLOCK_PAIRS + 1) + 2);
  words = random_words(9);
  host.commit_ok(39, words);
  words = random_words(10);
  words.carr_word = 32'h0123_4567;
  host.commit_ok(39, words);
  wait_samples(BLOCK_PAIRS * (samples.size() / BLOCK_PAIRS + 1) + 2);
  expect_error(REG_COMMIT, 39, ERR_BUSY, "COMMIT one block after the last");
  wait_samples(BLOCK_PAIRS * (samples.size() / BLOCK_PAIRS + 1) + 2);
  expect_error(REG_COMMIT, 39, ERR_BUSY, "COMMIT two blocks after the last");
  words.n = 0;
  host.stage(words);
  expect_error(REG_COMMIT, 39, ERR_RANGE, "COMMIT with N 0 while running");
  words.n = 33;
  host.stage(words);
  expect_error(REG_COMMIT, 39, ERR_RANGE, "COMMIT with N 33 while running");

  // A commit to an ARMED channel applies at its start sample
  begin
    pa_trk_tb_config cfg = exact_config(1, 9, samples.size() + 20 * BLOCK_PAIRS, 1, 1);
    host.configure(44, cfg);
    host.start_ok(44);
    words = random_words(11);
    host.commit_ok(44, words);
  end
  wait_samples(boundary + 4 * EXACT_EPOCH);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// stop_start: STOP, then START refused while STOPPING and accepted when IDLE,
// and a STOP of an ARMED channel
// ----------------------------------------------------------------------------
task automatic test_stop_start();
  pa_trk_tb_config cfg;
  longint          last;
  setup(600_000);
  last = block_ahead(20) + 37;
  exact_channel(6, 0, last, 1, 2);
  exact_channel(31, 1, last + 3 * BLOCK_PAIRS + EXACT_EPOCH, 2, 3);
  wait_samples(last + EXACT_EPOCH / 2);
  host.stop_ok(6);
  host.read_masks();
  expect_error(REG_START, 6, ERR_STATE, "START of a STOPPING channel");
  expect_error(REG_CHANNEL + CHANNEL_STRIDE * 6 + 4 * CFG_START, 32'h1, ERR_STATE,
               "configuration write to a STOPPING channel");
  wait_state(6, CH_IDLE, 4000);
  host.read_masks();
  exact_channel(6, 1, block_ahead(3) + 2 * EXACT_EPOCH + 11, 2, 4);

  // An ARMED channel stopped before its start sample gives nothing
  cfg = exact_config(0, 3, block_ahead(40), 1, 5);
  host.configure(17, cfg);
  host.start_ok(17);
  host.stop_ok(17);
  wait_state(17, CH_IDLE, 4000);

  // A STOP in the block where an interval of channel 31 ends
  wait_samples(last + 3 * BLOCK_PAIRS + 3 * EXACT_EPOCH - 120);
  host.stop_ok(31);
  wait_samples(samples.size() + 5 * EXACT_EPOCH);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// start_edges: starts at the first and last sample of block k + 2, and a
// missed start at the last sample of block k + 1
// ----------------------------------------------------------------------------
task automatic test_start_edges();
  pa_trk_tb_config cfg;
  longint          block;
  int              channels[3] = '{0, 3, 47};
  longint          offsets [3] = '{2 * BLOCK_PAIRS, 3 * BLOCK_PAIRS - 1, 2 * BLOCK_PAIRS - 1};
  setup(400_000);
  block = samples.size() / BLOCK_PAIRS + 6;
  foreach (channels[i]) begin
    cfg = exact_config(i % 2, i + 1, BLOCK_PAIRS * block + offsets[i] + EXACT_EPOCH - 1, 1, i);
    host.configure(channels[i], cfg);
  end
  wait_samples(BLOCK_PAIRS * block + 8);
  foreach (channels[i]) host.start_ok(channels[i]);
  if (samples.size() / BLOCK_PAIRS != block)
    pa_tb_log::error("the starts did not fall into one block");
  host.read_masks();
  wait_state(47, CH_MISSED, 4000);
  wait_state(0, CH_RUNNING, 4000);
  wait_state(3, CH_RUNNING, 4000);
  wait_samples(BLOCK_PAIRS * block + 3 * EXACT_EPOCH + 4 * BLOCK_PAIRS);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// commit_gaps: commits aimed at every cycle of the gap after each slot, to
// the channels that the lanes load in that gap
// ----------------------------------------------------------------------------
task automatic test_commit_gaps();
  longint first_block;
  int     tag = 0;
  setup(500_000);
  first_block = samples.size() / BLOCK_PAIRS + 30;
  for (int c = 0; c < NUM_CHANNELS; c++)
    exact_channel(c, c % 2, BLOCK_PAIRS * (first_block - 8 + c % 16) + 7 * c, 1, c % 16);

  for (int j = 0; j < GAP_CYCLES; j++) begin
    longint block = first_block + j;
    wait_samples(BLOCK_PAIRS * block);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      int             lane = (j + 3 * s) % NUM_LANES;
      int             channel = NUM_SLOTS * lane + (s + 1) % NUM_SLOTS;
      longint         target;
      bit             accepted;
      pa_trk_tb_words words = random_words(tag);
      tag = (tag + 1) % 16;
      host.stage(words);
      target = samples.edge_cycle[BLOCK_PAIRS*block-1] + PROC_OFFSET + SLOT_CYCLES * s +
          PROC_CYCLES + j;
      while (cycle < target - 40) @(posedge clk);
      host.command_at(REG_COMMIT, channel, target, accepted);
      if (!accepted) pa_tb_log::error($sformatf("COMMIT to channel %0d refused", channel));
      if (host.last_done - 1 != target)
        pa_tb_log::error($sformatf(
                         "COMMIT aimed at cycle %0d took cycle %0d", target, host.last_done - 1));
    end
  end
  wait_samples(BLOCK_PAIRS * (first_block + GAP_CYCLES) + 2 * EXACT_EPOCH);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// memory_start: twelve E1 channels, one in every lane's slot 0, started
// together at the first sample of block k + 2
// ----------------------------------------------------------------------------
task automatic test_memory_start();
  pa_trk_tb_signal signals[NUM_LANES];
  pa_trk_tb_config configs[NUM_LANES];
  longint          block;
  setup(2_200_000);
  for (int l = 0; l < NUM_LANES; l++) begin
    signals[l] = new(SIGNAL_E1, l + 1, l % 2, real'(rng.range(-4000, 4000)), 45.0, rng);
    load_signal(signals[l]);
  end
  block = samples.size() / BLOCK_PAIRS + 8;
  for (int l = 0; l < NUM_LANES; l++) begin
    configs[l] = signals[l].channel_config(BLOCK_PAIRS * (block + 2), l, 'h1000, 1, 5, l);
    plant.add_satellite(signals[l].make_satellite(BLOCK_PAIRS * (block + 2), l, configs[l].code_frac
                        ));
    host.configure(NUM_SLOTS * l, configs[l]);
  end
  wait_samples(BLOCK_PAIRS * block + 2);
  for (int l = 0; l < NUM_LANES; l++) host.start_ok(NUM_SLOTS * l);
  if (samples.size() / BLOCK_PAIRS != block)
    pa_tb_log::error("the starts did not fall into one block");
  host.read_masks();
  run_intervals(BLOCK_PAIRS * (block + 2), 1, 4 * INTERVAL_1MS);
  for (int l = 0; l < NUM_LANES; l += 5) report_prompt(NUM_SLOTS * l);
endtask

// ----------------------------------------------------------------------------
// fetch_burst: all 48 channels on shared memory codes with one start, so
// every component of every lane starts a word and an epoch in the same cycle,
// with code RAM writes beside them
// ----------------------------------------------------------------------------
task automatic test_fetch_burst();
  pa_trk_tb_signal signal;
  pa_trk_tb_config cfg;
  longint          start;
  setup(600_000);
  signal = new(SIGNAL_E1, 1, 0, 900.0, 48.0, rng);
  load_signal(signal);
  start = block_ahead(70);
  cfg = signal.channel_config(start, 3, 'h0800, 1, 3, 1);
  cfg.code_rate = 32'h4000_0000;
  signal.chip_rate = 0.25 * ADC_RATE;
  for (int p = 0; p < NUM_PORTS; p++) begin
    signal.port = p;
    plant.add_satellite(signal.make_satellite(start, 3, cfg.code_frac));
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    cfg.port = c % 2;
    cfg.tag  = c % 16;
    host.configure(c, cfg);
    host.start_ok(c);
  end

  // Code RAM writes while the bursts run
  wait_samples(start);
  while (samples.size() < start + 2 * 16368 + 2000)
    host.write_ok(REG_CODE + 4 * rng.range(1024, 3071), rng.bits32());
  finish_records();
endtask

// ----------------------------------------------------------------------------
// long_interval: GPS C/A with N = 32 at -10 kHz, from START and from a commit
// ----------------------------------------------------------------------------
task automatic test_long_interval();
  pa_trk_tb_signal ca;
  pa_trk_tb_config cfg;
  pa_trk_tb_words  words = new();
  longint          start;
  setup(14_000_000);
  ca    = new(SIGNAL_CA, 17, 0, -10000.0, 45.0, rng);
  start = block_ahead(4) + 61;
  cfg   = ca.channel_config(start, 0, 'h8000, 32, 8, 3);
  track_config(3, ca, cfg, 0);
  cfg.n   = 1;
  cfg.tag = 4;
  host.configure(44, cfg);
  host.start_ok(44);
  words.carr_word = cfg.carr_word;
  words.code_rate = cfg.code_rate;
  words.n         = 32;
  words.shift     = 9;
  words.tag       = 5;
  host.commit_ok(44, words);
  run_intervals(start, 32, INTERVAL_1MS + 3);
endtask

// ----------------------------------------------------------------------------
// fifo_full: the record FIFO fills while the host holds its reads, records
// are lost and counted, then the host pops again
// ----------------------------------------------------------------------------
task automatic test_fifo_full();
  bit     [31:0] value;
  bit     [47:0] lost;
  longint        first_block;
  setup(700_000);
  first_block = samples.size() / BLOCK_PAIRS + 30;
  for (int c = 0; c < NUM_CHANNELS; c++)
    exact_channel(c, c % 2, BLOCK_PAIRS * (first_block + c % 16) + 3 * c, 1, c % 16);
  host.write_ok(REG_THRESHOLD, 100);
  host.write_ok(REG_IRQ_ENABLE, 32'h3);
  wait_samples(BLOCK_PAIRS * first_block);
  host.reader_hold = 1;

  // Hold until the FIFO has been full for a while
  do begin
    wait_cycles(500);
    host.read_ok(REG_STATUS, value);
  end while (value[7:0] < RECORD_DEPTH);
  check_irq_pin("FIFO full");
  wait_samples(samples.size() + 12 * BLOCK_PAIRS);
  host.read_ok(REG_STATUS, value);
  if (value[7:0] != RECORD_DEPTH) pa_tb_log::error($sformatf("STATUS reads %0d", value[7:0]));
  host.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_OVERFLOW] || !value[IRQ_RECORDS])
    pa_tb_log::error($sformatf("IRQ_STATUS reads %h with the FIFO full", value));
  host.read_lost(lost);
  if (lost == 0) pa_tb_log::error("LOST reads zero after overflow");
  check_irq_pin("overflow");

  // Pop again, then clear LOST and OVERFLOW
  host.reader_hold = 0;
  wait_samples(samples.size() + 16 * BLOCK_PAIRS);
  host.write_ok(REG_LOST, 32'hFFFF_FFFF);
  host.write_ok(REG_LOST + 4, 32'hFFFF);
  host.write_ok(REG_IRQ_STATUS, 32'h1F);
  host.read_lost(lost);
  if (lost != 0) pa_tb_log::error($sformatf("LOST reads %h after clearing", lost));
  check_irq_pin("overflow cleared");
  wait_samples(samples.size() + EXACT_EPOCH);
  finish_records();
  if (scoreboard.records_lost == 0) pa_tb_log::error("no record was lost");
endtask

// ----------------------------------------------------------------------------
// rate: strobes closer than five cycles are ignored, and pauses delay blocks
// ----------------------------------------------------------------------------
task automatic test_rate();
  bit [31:0] value;
  int        gaps  [] = '{3, 4, 5, 5, 5, 6, 7, 9, 13, 1, 2};
  setup(900_000);
  for (int c = 0; c < 16; c++)
    exact_channel(3 * c, c % 2, block_ahead(12) + 40 * c + EXACT_EPOCH, 1, c);
  for (int i = 0; i < 60000; i++) begin
    adc_gaps.push_back(gaps[rng.range(0, gaps.size()-1)]);
    if (i % 9000 == 4000) adc_gaps.push_back(3000);
  end
  while (adc_gaps.size() > 0) begin
    wait_cycles(5000);
    host.read_ok(REG_SAMPLE_COUNT, value);
  end
  host.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_RATE]) pa_tb_log::error("IRQ_STATUS.RATE clear after fast strobes");
  if (samples.ignored == 0) pa_tb_log::error("no strobe was ignored");
  pa_tb_log::info($sformatf("%0d strobes ignored", samples.ignored));
  wait_samples(samples.size() + EXACT_EPOCH);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// reset: reset with channels running and records waiting, a transfer held
// over the reset, and accesses in the first cycle after it
// ----------------------------------------------------------------------------
task automatic test_reset();
  bit              [31:0] value;
  bit                     error;
  pa_trk_tb_signal        e5a;
  setup(900_000);
  e5a = new(SIGNAL_E5A, 4, 1, 1500.0, 46.0, rng);
  load_signal(e5a);
  track(40, e5a, block_ahead(3), 0, 'h4000, 1, 3, 1);
  for (int c = 0; c < 12; c++) exact_channel(4 * c + c % 4, c % 2, block_ahead(10) + 21 * c, 1, c);
  wait_samples(block_ahead(10) + EXACT_EPOCH + 6 * BLOCK_PAIRS);
  host.reader_hold = 1;
  wait_samples(samples.size() + 2 * EXACT_EPOCH + 100);
  host.stop_reader();

  // Reset in the middle of a block with a read held open over it
  assert_reset(1);
  host.probe_reset(6);
  repeat (3) @(negedge clk);
  @(posedge clk);
  adc_restart = 1;
  fork
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    host.read(REG_SAMPLE_COUNT, value, error);
  join
  host.reset_state();
  if (error) pa_tb_log::error("read in the first cycle after reset refused");
  if (value > 1) pa_tb_log::error($sformatf("SAMPLE_COUNT reads %0d just after reset", value));
  host.read_masks();
  host.read_ok(REG_STATUS, value);
  if (value != 0) pa_tb_log::error($sformatf("STATUS reads %0d after reset", value));
  host.read_ok(REG_IRQ_STATUS, value);
  for (int w = 0; w < CFG_WORDS; w++)
    host.read_ok(REG_CHANNEL + CHANNEL_STRIDE * 40 + 4 * w, value);

  // Second reset, with a write in the first cycle after it
  assert_reset(2);
  @(posedge clk);
  adc_restart = 1;
  fork
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    host.write_ok(REG_THRESHOLD, 32'h42);
  join
  host.reset_state();
  host.read_ok(REG_THRESHOLD, value);

  // Channels run again after the reset
  host.load_families();
  next_code_word = 0;
  e5a = new(SIGNAL_E5A, 4, 0, -700.0, 46.0, rng);
  load_signal(e5a);
  track(41, e5a, block_ahead(3) + 9, 2, 'h4000, 1, 3, 2);
  for (int c = 0; c < 6; c++) exact_channel(7 * c, c % 2, block_ahead(10) + 33 * c, 1, c);
  host.reader_on   = 1;
  host.reader_hold = 0;
  wait_samples(block_ahead(3) + INTERVAL_1MS + 2000);
  finish_records();
endtask

// ----------------------------------------------------------------------------
// saturation: full-scale sums at every rotation, with and without combining
// ----------------------------------------------------------------------------
task automatic test_saturation();
  pa_tb_code       zero = new(1023);
  pa_tb_satellite  satellite;
  pa_trk_tb_config cfg = new();
  bit              zeros            [] = new[1024];
  longint          start;
  setup(300_000);
  plant.noise_on = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    satellite = new(p, zero, 1.0e6, 0.0, 0.0, 100.0);
    satellite.carrier_phase = 1.25 * 3.14159265358979323846;
    plant.add_satellite(satellite);
  end
  host.load_bits(0, zeros);
  start = block_ahead(4);
  for (int i = 0; i < 8; i++) begin
    cfg.port         = i % 2;
    cfg.data_en      = 1;
    cfg.pilot_en     = i >= 4;
    cfg.combine      = i >= 4;
    cfg.rotation     = i % 4;
    cfg.code_len     = 1023;
    cfg.n            = 1;
    cfg.shift        = i % 3;
    cfg.tag          = i;
    cfg.start_sample = 32'(start + 13 * i);
    cfg.code_rate    = 32'h7FFF_FFFF;
    for (int c = 0; c < NUM_COMPS; c++) begin
      cfg.comp[c].memory  = 1;
      cfg.comp[c].spacing = 'h4000;
    end
    host.configure(6 * i, cfg);
    host.start_ok(6 * i);
  end
  wait_samples(start + 4 * 2046 + 200);
  finish_records();
  for (int i = 0; i < 8; i++) begin
    pa_trk_tb_record record = scoreboard.last_record[6*i];
    if (record == null) continue;
    if (!record.words[REC_FLAGS][FLAG_OUT_SAT])
      pa_tb_log::error($sformatf("channel %0d: OUT_SAT clear in the model", 6 * i));
    if (i >= 4 && !record.words[REC_FLAGS][FLAG_COMB_SAT])
      pa_tb_log::error($sformatf("channel %0d: COMB_SAT clear in the model", 6 * i));
  end
endtask

// ----------------------------------------------------------------------------
// acc_saturation: full-scale input over an interval of 3.2 million samples,
// so the sums saturate and the record says so
// ----------------------------------------------------------------------------
task automatic test_acc_saturation();
  pa_tb_code       zero = new(10230);
  pa_tb_satellite  satellite;
  pa_trk_tb_config cfg = new();
  bit              zeros             [] = new[10240];
  longint          start;
  setup(17_000_000);
  plant.noise_on = 0;
  satellite = new(1, zero, 1.0e6, 0.0, 0.0, 100.0);
  satellite.carrier_phase = 1.25 * 3.14159265358979323846;
  plant.add_satellite(satellite);
  host.load_bits(0, zeros);
  start            = block_ahead(3);
  cfg.port         = 1;
  cfg.data_en      = 1;
  cfg.pilot_en     = 1;
  cfg.combine      = 1;
  cfg.rotation     = 1;
  cfg.code_len     = 10230;
  cfg.n            = 32;
  cfg.shift        = 16;
  cfg.tag          = 6;
  cfg.start_sample = 32'(start);
  cfg.code_rate    = 32'h1A00_0000;
  cfg.carr_frac    = 32'h1800_0000;
  for (int c = 0; c < NUM_COMPS; c++) begin
    cfg.comp[c].memory  = 1;
    cfg.comp[c].spacing = 'h2000;
  end
  host.configure(23, cfg);
  host.start_ok(23);
  wait_samples(start + longint'(32.0 * 10230.0 * 4294967296.0 / real'(cfg.code_rate)) + 600);
  finish_records();
  if (scoreboard.last_record[23] == null) pa_tb_log::error("no record of the long interval");
  else if (!scoreboard.last_record[23].words[REC_FLAGS][FLAG_ACC_SAT])
    pa_tb_log::error("ACC_SAT clear in the model");
endtask

// ----------------------------------------------------------------------------
// random_traffic: random commands, configuration writes, reads, record
// holds and strobe gaps over running channels
// ----------------------------------------------------------------------------
// A random exact-rate channel, with a C/A pilot of another PRN on half of them
function automatic pa_trk_tb_config random_config(longint last);
  pa_trk_tb_config cfg = exact_config(
      rng.range(0, 1), rng.range(1, 32), last, rng.range(1, 2), rng.range(0, 15)
  );
  cfg.comp[0].spacing = rng.range(0, 'h8000);
  cfg.rotation        = rng.range(0, 3);
  cfg.shift           = rng.range(0, 5);
  if (rng.range(0, 1)) begin
    cfg.pilot_en        = 1;
    cfg.combine         = rng.range(0, 1);
    cfg.comp[1].family  = FAMILY_CA;
    cfg.comp[1].init_a  = 'h3FF;
    cfg.comp[1].init_b  = pa_trk_tb_host::ca_init_b(rng.range(1, 32));
    cfg.comp[1].spacing = rng.range(0, 'h8000);
  end
  return cfg;
endfunction

task automatic test_random_traffic();
  bit     [31:0] value;
  bit            accepted;
  int            code;
  longint        end_sample;
  int            gaps       [] = '{2, 3, 4, 6, 8, 40, 700};
  setup(1_500_000);
  for (int c = 0; c < NUM_CHANNELS; c += 2) begin
    pa_trk_tb_config cfg = random_config(block_ahead(40) + rng.range(0, 8000));
    host.configure(c, cfg);
    host.start_ok(c);
  end
  end_sample = samples.size() + 220 * BLOCK_PAIRS;
  while (samples.size() < end_sample) begin
    int channel = rng.range(0, NUM_CHANNELS - 1);
    case (rng.range(
        0, 11
    ))
      0, 1, 2: begin
        pa_trk_tb_words words = random_words(rng.range(0, 15));
        words.shift = rng.range(0, 6);
        if (rng.range(0, 15) == 0) words.n = 0;
        host.stage(words);
        host.command(REG_COMMIT, channel, accepted, code);
      end
      3: host.command(REG_STOP, channel, accepted, code);
      4, 5: begin
        pa_trk_tb_config cfg = random_config(samples.size() + rng.range(-300, 3000) + EXACT_EPOCH);
        host.configure(channel, cfg, 0);
        host.command(REG_START, channel, accepted, code);
      end
      6:
      host.write(REG_CHANNEL + CHANNEL_STRIDE * channel + 4 * rng.range(0, CFG_WORDS - 1),
                 rng.bits32(), accepted);
      7: host.read_masks();
      8: begin
        host.read_ok(REG_CODE + 4 * rng.range(0, CODE_WORDS - 1), value);
        host.read_ok(REG_SAMPLE_COUNT, value);
        host.read_ok(REG_IRQ_STATUS, value);
      end
      9: host.reader_hold = !host.reader_hold;
      10: repeat (rng.range(1, 30)) adc_gaps.push_back(gaps[rng.range(0, gaps.size()-1)]);
      default: host.write(REG_FAMILY + 4 * rng.range(6, 15), rng.bits32(), accepted);
    endcase
    wait_cycles(rng.range(0, 400));
  end
  host.reader_hold = 0;
  wait_samples(samples.size() + 2 * EXACT_EPOCH);
  finish_records();
endtask
