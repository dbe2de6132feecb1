// ============================================================================
// pa_trk_tb_scoreboard.svh : register model, bus monitor and record checks
// ============================================================================

// Outcomes that the monitor allows for one access
class pa_trk_tb_outcome;
  bit       accept;
  bit [7:0] codes;

  function void allow(int code);
    if (code == ERR_NONE) accept = 1;
    else codes[code] = 1;
  endfunction

  function string describe();
    string text = accept ? "accept" : "";
    for (int code = 1; code < 8; code++) begin
      pa_trk_error_e name = pa_trk_error_e'(code);
      if (codes[code]) text = {text, text == "" ? "" : " or ", name.name()};
    end
    return text;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Scoreboard
// ----------------------------------------------------------------------------
// Sees every completed APB transfer at the pins. It predicts whether the
// access is refused and with which code, checks the read data of every
// register whose value it knows, and hands accepted commands to the model
// with the sample counter of their cycle. Records read by the host are
// matched against the model by channel and sequence number.
class pa_trk_tb_scoreboard;
  pa_trk_tb_model          model;
  pa_trk_tb_samples        samples;

  // ---- Register shadows ----
  pa_trk_tb_config         configs            [NUM_CHANNELS];
  pa_trk_tb_family         families           [NUM_FAMILIES];
  bit                      code_ram           [          ];
  bit                      code_written       [  CODE_WORDS];
  bit               [31:0] stage_carr;
  bit               [31:0] stage_rate;
  bit               [31:0] stage_ctrl;
  bit               [ 7:0] threshold;
  bit               [ 4:0] irq_enable;
  bit               [ 7:0] error_codes;
  longint                  error_set_cycle;
  longint                  error_clear_cycle;
  longint                  rate_clear_cycle;
  longint                  missed_clear_cycle;
  longint                  reset_cycle;

  // ---- Bus monitor state ----
  longint                  setup_cycle;
  longint                  pop_cycle;
  bit                      was_reset;

  // ---- Record checks ----
  int                      records_checked;
  int                      records_lost;
  longint                  worst_latency;
  longint                  latency_limit;
  longint                  last_block;
  bit               [47:0] lost_pending;
  pa_trk_tb_record         last_record        [NUM_CHANNELS];
  int                      refusals;
  int                      commands;

  function new(pa_trk_tb_model model);
    this.model   = model;
    this.samples = model.samples;
    code_ram     = new[CODE_WORDS * 32];
    foreach (code_written[w]) code_written[w] = 0;
    latency_limit   = 3000;
    worst_latency   = 0;
    records_checked = 0;
    records_lost    = 0;
    refusals        = 0;
    commands        = 0;
    reset(0);
  endfunction

  // Registers return to zero, the code RAM keeps its words
  function void reset(longint cycle);
    foreach (configs[c]) configs[c] = new();
    foreach (families[f]) families[f] = new();
    stage_carr         = '0;
    stage_rate         = '0;
    stage_ctrl         = '0;
    threshold          = '0;
    irq_enable         = '0;
    error_codes        = 8'h01;
    error_set_cycle    = -1;
    error_clear_cycle  = cycle;
    rate_clear_cycle   = cycle;
    missed_clear_cycle = cycle;
    reset_cycle        = cycle;
    setup_cycle        = -1;
    pop_cycle          = -100;
    last_block         = -1;
    lost_pending       = '0;
    model.reset();
  endfunction

  function longint stamp_at(longint cycle);
    return samples.count_before(cycle) / BLOCK_PAIRS;
  endfunction

  function pa_trk_tb_words staged_words();
    pa_trk_tb_words words = new();
    words.carr_word = stage_carr;
    words.code_rate = stage_rate;
    words.set_control(stage_ctrl);
    return words;
  endfunction

  // States of a channel at any cycle of the transfer
  function pa_trk_tb_states states_during(int channel, longint first, longint last);
    return model.states(channel, first) | model.states(channel, last);
  endfunction

  // ---- Bus monitor ----
  function void sample_bus(logic rst_n, logic psel, logic penable, logic pwrite, logic pready,
                           logic pslverr, logic [ADDR_W-1:0] paddr, logic [31:0] pwdata,
                           logic [31:0] prdata, longint cycle);
    if (rst_n !== 1'b1) begin
      was_reset = 1;
      return;
    end
    if (was_reset) begin
      reset(cycle);
      was_reset = 0;
    end
    if (psel === 1'b1 && penable !== 1'b1) setup_cycle = cycle;
    if (psel !== 1'b1 || penable !== 1'b1 || pready !== 1'b1) return;
    if ($isunknown(pwrite) || $isunknown(paddr) || $isunknown(pslverr)) begin
      pa_tb_log::error($sformatf("cycle %0d: unknown APB control at completion", cycle));
      return;
    end
    complete(pwrite, {paddr[ADDR_W-1:2], 2'b00}, pwdata, prdata, pslverr, setup_cycle, cycle);
  endfunction

  // A transfer that completed at `cycle`
  function void complete(bit write, bit [ADDR_W-1:0] address, bit [31:0] wdata, bit [31:0] rdata,
                         bit error, longint first, longint cycle);
    pa_trk_tb_outcome outcome = new();
    int waits = int'(cycle - first - 1);
    string what = $sformatf("%s of %h at cycle %0d", write ? "write" : "read", address, cycle);
    predict(write, address, wdata, first, cycle, outcome);
    check_waits(write, address, waits, cycle, what);

    if (error) begin
      int code_mask = outcome.codes;
      if (code_mask == 0) begin
        pa_tb_log::error($sformatf("%s: refused, expected %s", what, outcome.describe()));
        code_mask = 8'hFE;
      end
      refusals++;
      error_codes     = code_mask[7:0];
      error_set_cycle = cycle;
      if (!write && rdata != 0)
        pa_tb_log::error($sformatf("%s: refused read returns %h", what, rdata));
      return;
    end
    if (!outcome.accept)
      pa_tb_log::error($sformatf("%s: accepted, expected %s", what, outcome.describe()));
    if (write) apply_write(address, wdata, cycle);
    else check_read(address, rdata, first, cycle, what);
  endfunction

  // ---- Refusal prediction ----
  function void predict(bit write, bit [ADDR_W-1:0] address, bit [31:0] wdata, longint first,
                        longint cycle, pa_trk_tb_outcome outcome);
    outcome.accept = 0;
    outcome.codes  = '0;
    if (!mapped(address)) begin
      outcome.allow(ERR_ADDRESS);
      return;
    end
    if (!write) begin
      outcome.allow(ERR_NONE);
      return;
    end
    if (address == REG_START || address == REG_STOP || address == REG_COMMIT) begin
      predict_command(address, wdata[5:0], first, cycle, outcome);
    end else if (address == REG_POP) begin
      outcome.allow(ERR_NONE);
      outcome.allow(ERR_EMPTY);
    end else if (in_channels(address)) begin
      int              channel = (address - REG_CHANNEL) / CHANNEL_STRIDE;
      pa_trk_tb_states states = states_during(channel, first, cycle);
      if (states[CH_IDLE] || states[CH_MISSED]) outcome.allow(ERR_NONE);
      if (states[CH_ARMED] || states[CH_RUNNING] || states[CH_STOPPING]) outcome.allow(ERR_STATE);
    end else if (in_families(address)) begin
      bit maybe_busy = 0;
      bit surely_busy = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        pa_trk_tb_states states = states_during(c, first, cycle);
        pa_trk_tb_states busy = states & pa_trk_tb_states'((1 << CH_ARMED) | (1 << CH_RUNNING) |
                                                           (1 << CH_STOPPING));
        if (busy != 0) maybe_busy = 1;
        if (busy == states) surely_busy = 1;
      end
      if (!surely_busy) outcome.allow(ERR_NONE);
      if (maybe_busy) outcome.allow(ERR_STATE);
    end else begin
      outcome.allow(ERR_NONE);
    end
  endfunction

  function void predict_command(bit [ADDR_W-1:0] address, int channel, longint first, longint cycle,
                                pa_trk_tb_outcome outcome);
    pa_trk_tb_states states;
    pa_trk_tb_states good;
    if (channel >= NUM_CHANNELS) begin
      outcome.allow(ERR_CHANNEL);
      return;
    end
    states = states_during(channel, first, cycle);
    if (address == REG_START) good = states & pa_trk_tb_states'((1 << CH_IDLE) | (1 << CH_MISSED));
    else good = states & pa_trk_tb_states'((1 << CH_ARMED) | (1 << CH_RUNNING));
    if (good != states) outcome.allow(ERR_STATE);
    if (good == 0) return;
    if (address == REG_START) begin
      string reason = configs[channel].illegal(families);
      outcome.allow(reason == "" ? ERR_NONE : ERR_CONFIG);
    end else if (address == REG_COMMIT) begin
      pa_trk_tb_words words = staged_words();
      pa_trk_tb_life  life = model.current(channel);
      longint         stamp = stamp_at(cycle);
      if (words.n < MIN_N || words.n > MAX_N || words.code_rate >= 32'h8000_0000) begin
        outcome.allow(ERR_RANGE);
      end else if (life != null && life.commits.size() > 0 &&
                   (life.commits[$].stamp == stamp - 1 || life.commits[$].stamp == stamp - 2)) begin
        outcome.allow(ERR_BUSY);
      end else begin
        outcome.allow(ERR_NONE);
      end
    end else begin
      outcome.allow(ERR_NONE);
    end
  endfunction

  // ---- Address regions ----
  function bit in_channels(bit [ADDR_W-1:0] address);
    return address >= REG_CHANNEL && address < REG_CHANNEL + NUM_CHANNELS * CHANNEL_STRIDE;
  endfunction

  function bit in_families(bit [ADDR_W-1:0] address);
    return address >= REG_FAMILY && address < REG_FAMILY + NUM_FAMILIES * FAMILY_STRIDE;
  endfunction

  function bit in_code(bit [ADDR_W-1:0] address);
    return address >= REG_CODE && address < REG_CODE + 4 * CODE_WORDS;
  endfunction

  function bit in_record(bit [ADDR_W-1:0] address);
    return address >= REG_RECORD && address < REG_RECORD + 4 * RECORD_WORDS;
  endfunction

  function bit mapped(bit [ADDR_W-1:0] address);
    if (address <= REG_ERROR) return 1;
    if (address >= REG_STAGE_CARR && address <= REG_STAGE_CTRL) return 1;
    if (address >= REG_IDLE && address <= REG_LOST + 4) return 1;
    if (in_families(address)) return 1;
    if (in_record(address)) return 1;
    if (in_channels(address)) return 1;
    if (in_code(address)) return 1;
    return 0;
  endfunction

  // ---- Wait states ----
  function void check_waits(bit write, bit [ADDR_W-1:0] address, int waits, longint cycle,
                            string what);
    int exact = -1;
    int limit = 0;
    if (in_code(address)) begin
      limit = 64;
    end else if (in_channels(address)) begin
      limit = 16;
    end else if (!mapped(address)) begin
      limit = 16;
    end else if (write && address == REG_START) begin
      limit = 16;
    end else if (write && address == REG_POP && cycle - pop_cycle < 16) begin
      limit = 4;
    end else if (write) begin
      exact = 0;
    end else if (in_record(address) && cycle - pop_cycle < 16) begin
      limit = 4;
    end else begin
      exact = 1;
    end
    if (exact >= 0 && waits != exact)
      pa_tb_log::error($sformatf("%s: %0d wait states, expected %0d", what, waits, exact));
    if (exact < 0 && waits > limit)
      pa_tb_log::error($sformatf("%s: %0d wait states, limit %0d", what, waits, limit));
  endfunction

  // ---- Accepted writes ----
  function void apply_write(bit [ADDR_W-1:0] address, bit [31:0] wdata, longint cycle);
    int channel = wdata[5:0];
    if (address == REG_START) begin
      longint stamp = stamp_at(cycle);
      pa_trk_tb_life life = model.start(
          channel, configs[channel], stamp, cycle, families, code_ram
      );
      commands++;
      pa_tb_log::debug($sformatf(
                       "cycle %0d START %0d stamp %0d S %0d%s",
                       cycle,
                       channel,
                       stamp,
                       life.start_sample,
                       life.missed ? " (missed)" : ""
                       ));
    end else if (address == REG_STOP) begin
      commands++;
      model.stop(channel, stamp_at(cycle), cycle);
      pa_tb_log::debug($sformatf("cycle %0d STOP %0d stamp %0d", cycle, channel, stamp_at(cycle)));
    end else if (address == REG_COMMIT) begin
      commands++;
      model.commit(channel, staged_words(), stamp_at(cycle), cycle);
      pa_tb_log::debug($sformatf(
                       "cycle %0d COMMIT %0d stamp %0d tag %0d",
                       cycle,
                       channel,
                       stamp_at(
                           cycle
                       ),
                       stage_ctrl[19:16]
                       ));
    end else if (address == REG_POP) begin
      pop_cycle = cycle;
    end else if (address == REG_THRESHOLD) begin
      threshold = wdata[7:0];
    end else if (address == REG_IRQ_ENABLE) begin
      irq_enable = wdata[4:0];
    end else if (address == REG_IRQ_STATUS) begin
      if (wdata[IRQ_ERROR]) error_clear_cycle = cycle;
      if (wdata[IRQ_RATE]) rate_clear_cycle = cycle;
      if (wdata[IRQ_MISSED]) missed_clear_cycle = cycle;
    end else if (address == REG_STAGE_CARR) begin
      stage_carr = wdata;
    end else if (address == REG_STAGE_RATE) begin
      stage_rate = wdata;
    end else if (address == REG_STAGE_CTRL) begin
      stage_ctrl = wdata & 32'h000F_1F3F;
    end else if (in_families(address)) begin
      int offset = address - REG_FAMILY;
      families[offset/FAMILY_STRIDE].set_word((offset % FAMILY_STRIDE) / 4, wdata);
    end else if (in_channels(address)) begin
      int offset = address - REG_CHANNEL;
      configs[offset/CHANNEL_STRIDE].set_word((offset % CHANNEL_STRIDE) / 4, wdata);
    end else if (in_code(address)) begin
      int word = (address - REG_CODE) / 4;
      for (int i = 0; i < 32; i++) code_ram[32*word+i] = wdata[i];
      code_written[word] = 1;
    end
  endfunction

  // ---- Read data ----
  function void check_read(bit [ADDR_W-1:0] address, bit [31:0] rdata, longint first, longint cycle,
                           string what);
    bit [31:0] expected;
    bit [31:0] known = '1;
    if (address == REG_ID) begin
      expected = EXPECTED_ID;
    end else if (address == REG_START || address == REG_STOP || address == REG_COMMIT ||
                 address == REG_POP) begin
      expected = '0;
    end else if (address == REG_STATUS) begin
      if (rdata[31:8] != 0 || rdata[7:0] > RECORD_DEPTH)
        pa_tb_log::error($sformatf("%s: STATUS reads %h", what, rdata));
      return;
    end else if (address == REG_SAMPLE_COUNT) begin
      expected = 32'(samples.count_before(cycle));
    end else if (address == REG_THRESHOLD) begin
      expected = {24'h0, threshold};
    end else if (address == REG_IRQ_ENABLE) begin
      expected = {27'h0, irq_enable};
    end else if (address == REG_IRQ_STATUS) begin
      check_irq_status(rdata, first, cycle, what);
      return;
    end else if (address == REG_ERROR) begin
      if (rdata[31:4] != 0 || !error_codes[rdata[3:0]])
        pa_tb_log::error($sformatf(
                         "%s: ERROR reads %0d, expected one of %b", what, rdata, error_codes));
      return;
    end else if (address == REG_STAGE_CARR) begin
      expected = stage_carr;
    end else if (address == REG_STAGE_RATE) begin
      expected = stage_rate;
    end else if (address == REG_STAGE_CTRL) begin
      expected = stage_ctrl;
    end else if (address >= REG_IDLE && address < REG_LOST) begin
      check_mask(address, rdata, first, cycle, what);
      return;
    end else if (address >= REG_LOST && address <= REG_LOST + 4) begin
      if (address == REG_LOST + 4 && rdata[31:16] != 0)
        pa_tb_log::error($sformatf("%s: LOST_HI reads %h", what, rdata));
      return;
    end else if (in_families(address)) begin
      int offset = address - REG_FAMILY;
      expected = families[offset/FAMILY_STRIDE].word((offset % FAMILY_STRIDE) / 4);
    end else if (in_record(address)) begin
      return;
    end else if (in_channels(address)) begin
      int offset = address - REG_CHANNEL;
      expected = configs[offset/CHANNEL_STRIDE].word((offset % CHANNEL_STRIDE) / 4);
    end else if (in_code(address)) begin
      int word = (address - REG_CODE) / 4;
      if (!code_written[word]) return;
      for (int i = 0; i < 32; i++) expected[i] = code_ram[32*word+i];
    end else begin
      return;
    end
    if ((rdata & known) != (expected & known))
      pa_tb_log::error($sformatf("%s: reads %h, expected %h", what, rdata, expected));
  endfunction

  // A sticky source is checked only where no set or clear lies within a
  // few cycles of the read
  function void check_irq_status(bit [31:0] rdata, longint first, longint cycle, string what);
    int expected_error = sticky(error_set_cycle, error_clear_cycle, first, cycle);
    int expected_rate = sticky(samples.ignored_last_cycle, rate_clear_cycle, first, cycle);
    int expected_missed = missed_expectation(first, cycle);
    if (rdata[31:5] != 0) pa_tb_log::error($sformatf("%s: IRQ_STATUS reads %h", what, rdata));
    if (expected_error >= 0 && rdata[IRQ_ERROR] != expected_error)
      pa_tb_log::error($sformatf("%s: IRQ_STATUS.ERROR is %0d", what, rdata[IRQ_ERROR]));
    if (expected_rate >= 0 && rdata[IRQ_RATE] != expected_rate)
      pa_tb_log::error($sformatf("%s: IRQ_STATUS.RATE is %0d", what, rdata[IRQ_RATE]));
    if (expected_missed >= 0 && rdata[IRQ_MISSED] != expected_missed)
      pa_tb_log::error($sformatf("%s: IRQ_STATUS.MISSED is %0d", what, rdata[IRQ_MISSED]));
  endfunction

  // 1 or 0 when the bit is known, -1 otherwise
  function int sticky(longint set_cycle, longint clear_cycle, longint first, longint cycle);
    if (set_cycle > clear_cycle + 2 && set_cycle + 3 <= first) return 1;
    if (set_cycle < clear_cycle - 2 && clear_cycle + 1 <= first) return 0;
    if (set_cycle < 0 && clear_cycle + 1 <= first) return 0;
    return -1;
  endfunction

  function int missed_expectation(longint first, longint cycle);
    int result = 0;
    foreach (model.lives[c, l]) begin
      pa_trk_tb_life life = model.lives[c][l];
      longint        full;
      if (!life.missed || life.stopped) continue;
      full = samples.full_cycle(life.stamp + 1);
      if (full < 0) continue;
      if (full + model.settle < first && full > missed_clear_cycle + 2) return 1;
      if (full + model.settle >= missed_clear_cycle - 2 && full <= cycle) result = -1;
    end
    return result;
  endfunction

  // State masks, read at any cycle of the transfer
  function void check_mask(bit [ADDR_W-1:0] address, bit [31:0] rdata, longint first, longint cycle,
                           string what);
    int state = (address - REG_IDLE) / 8;
    int high = (address - REG_IDLE) % 8 != 0;
    for (int b = 0; b < 32; b++) begin
      int              channel = 32 * high + b;
      pa_trk_tb_states states;
      if (channel >= NUM_CHANNELS) begin
        if (rdata[b]) pa_tb_log::error($sformatf("%s: bit %0d set", what, b));
        continue;
      end
      states = states_during(channel, first, cycle);
      if (rdata[b] && !states[state])
        pa_tb_log::error(
            $sformatf(
            "%s: channel %0d shows state %0d, model allows %b", what, channel, state, states));
      if (!rdata[b] && states == pa_trk_tb_states'(1 << state))
        pa_tb_log::error($sformatf("%s: channel %0d lacks state %0d", what, channel, state));
    end
  endfunction

  // ---- Records ----
  // Checks a record read over APB. It reached the FIFO after cycle `after`
  // and by cycle `arrival`, and `at_head` says the FIFO held nothing before
  // it.
  function void check_record(bit [31:0] words[RECORD_WORDS], longint after, longint arrival,
                             bit at_head);
    int              channel = words[REC_HEAD][5:0];
    int              seq = words[REC_HEAD][31:16];
    pa_trk_tb_life   owner = null;
    pa_trk_tb_record expected = null;
    int              skipped = 0;
    if (channel >= NUM_CHANNELS) begin
      pa_tb_log::error($sformatf("record of channel %0d:%s", channel, dump(words)));
      return;
    end

    // The first unread record of the channel with this sequence number
    for (int l = 0; l < model.lives[channel].size(); l++) begin
      pa_trk_tb_life life = model.lives[channel][l];
      int            passed = 0;
      life.advance(samples);
      for (int r = life.taken; r < life.records.size(); r++) begin
        if (life.records[r].seq == seq) begin
          owner    = life;
          expected = life.records[r];
          break;
        end
        passed++;
      end
      if (owner != null) begin
        skipped += passed;
        break;
      end
      skipped += passed;
    end
    if (expected == null) begin
      pa_tb_log::error($sformatf("record that the model does not give:%s", dump(words)));
      return;
    end

    // Records skipped on the way are lost
    for (int l = 0; l < model.lives[channel].size(); l++) begin
      pa_trk_tb_life life = model.lives[channel][l];
      if (life == owner) break;
      life.taken = life.records.size();
    end
    while (owner.records[owner.taken] != expected) owner.taken++;
    if (skipped > 0) begin
      lost_pending[channel] = 1;
      records_lost += skipped;
      pa_tb_log::info($sformatf(
                      "channel %0d: %0d records missing before seq %0d", channel, skipped, seq));
    end
    owner.taken++;
    records_checked++;
    last_record[channel] = expected;
    compare(expected, words);

    // Order of blocks
    if (expected.block < last_block)
      pa_tb_log::error($sformatf(
                       "%s: block %0d leaves after a record of block %0d",
                       expected.describe(),
                       expected.block,
                       last_block
                       ));
    if (expected.block > last_block) last_block = expected.block;

    // Latency from the strobe of the interval's last sample. The limit holds
    // for strobes at the nominal rate, since a block cannot be processed
    // before it fills.
    if (at_head) check_latency(expected, after, arrival);
  endfunction

  function void check_latency(pa_trk_tb_record record, longint after, longint arrival);
    longint full = samples.full_cycle(record.block);
    longint left = BLOCK_PAIRS * record.block + BLOCK_PAIRS - 1 - record.last_sample;
    longint last_processed = full + PROC_OFFSET + SLOT_CYCLES * (record.channel % NUM_SLOTS) +
        PROC_CYCLES - 1;
    longint latency = arrival - record.last_cycle;
    if (full - record.last_cycle == STROBE_CYCLES * left) begin
      if (latency > worst_latency) worst_latency = latency;
      if (after - record.last_cycle > latency_limit)
        pa_tb_log::error($sformatf(
                         "%s: at the head %0d cycles after its last sample",
                         record.describe(),
                         after - record.last_cycle
                         ));
    end
    if (after > last_processed + 72)
      pa_tb_log::error($sformatf(
                       "%s: in the FIFO %0d cycles after the slot's last processing cycle",
                       record.describe(),
                       after - last_processed
                       ));
  endfunction

  function void compare(pa_trk_tb_record expected, bit [31:0] words[RECORD_WORDS]);
    string names[RECORD_WORDS] = '{
        "HEAD       ",
        "FLAGS      ",
        "X          ",
        "SAMPLE     ",
        "CODE_FRAC  ",
        "CARR_CYCLES",
        "CARR_FRAC  ",
        "DATA_E     ",
        "DATA_P     ",
        "DATA_L     ",
        "PILOT_E    ",
        "PILOT_P    ",
        "PILOT_L    ",
        "COMB_E     ",
        "COMB_P     ",
        "COMB_L     "
    };
    bit same = 1;
    foreach (words[w]) if (words[w] != expected.words[w]) same = 0;
    if (same) return;
    pa_tb_log::error($sformatf("%s differs from the model", expected.describe()));
    foreach (words[w])
    if (words[w] != expected.words[w])
      pa_tb_log::info($sformatf("  %s seen %h expected %h", names[w], words[w], expected.words[w]));
  endfunction

  function string dump(bit [31:0] words[RECORD_WORDS]);
    string text = "";
    foreach (words[w]) text = {text, $sformatf(" %h", words[w])};
    return text;
  endfunction

  // Channels whose LOST bit must be set
  function void confirm_lost(bit [47:0] lost);
    for (int c = 0; c < NUM_CHANNELS; c++)
    if (lost_pending[c] && !lost[c])
      pa_tb_log::error($sformatf("channel %0d lost a record, LOST bit clear", c));
    lost_pending = '0;
  endfunction

  // Every record whose last sample came more than `margin` cycles before
  // `now` must have been read, unless its channel's LOST bit is set
  function void final_check(longint now, longint margin, bit [47:0] lost);
    model.advance_all();
    foreach (model.lives[c, l]) begin
      pa_trk_tb_life life = model.lives[c][l];
      for (int r = life.taken; r < life.records.size(); r++) begin
        if (life.records[r].last_cycle + margin > now) break;
        if (lost[c]) begin
          records_lost++;
          continue;
        end
        pa_tb_log::error($sformatf("%s was never read", life.records[r].describe()));
      end
    end
    confirm_lost(lost);
  endfunction

  // Records that the model gives and that have not been read
  function int unread();
    int count = 0;
    model.advance_all();
    foreach (model.lives[c, l]) count += model.lives[c][l].records.size() - model.lives[c][l].taken;
    return count;
  endfunction
endclass
