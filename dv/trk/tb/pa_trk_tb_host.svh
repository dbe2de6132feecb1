// ============================================================================
// pa_trk_tb_host.svh : APB host with channel, code and record tasks
// ============================================================================

class pa_trk_tb_host extends pa_tb_apb_host;
  pa_trk_tb_scoreboard scoreboard;

  // ---- Record reader state ----
  bit                  reader_on;
  bit                  reader_hold;
  bit                  reader_busy;
  int                  poll_gap;
  int                  known;
  longint              arrivals    [$];
  longint              earliest    [$];
  bit                  heads       [$];
  longint              last_poll;
  int                  popped;
  int                  start_waits;

  function new(virtual pa_tb_bus_if bus);
    super.new(bus, REG_ERROR);
    reader_on   = 0;
    reader_hold = 0;
    reader_busy = 0;
    poll_gap    = 0;
    popped      = 0;
    start_waits = 0;
    reset_state();
  endfunction

  virtual function string error_name(int code);
    pa_trk_error_e name = pa_trk_error_e'(code);
    return name.name();
  endfunction

  function void reset_state();
    known     = 0;
    last_poll = bus.cycle;
    arrivals.delete();
    earliest.delete();
    heads.delete();
  endfunction

  // ---- Code families ----
  // Section 9 of the specification: family 0 GPS C/A, 1 GPS L5, 2 Galileo E5a
  static function pa_trk_tb_family family_setting(int family);
    pa_trk_tb_family setting;
    case (family)
      FAMILY_CA:  setting = new(10, 'h0204, 'h03A6, 0);
      FAMILY_L5:  setting = new(13, 'h1B00, 'h18ED, 8190);
      FAMILY_E5A: setting = new(14, 'h20A1, 'h28D8, 0);
      default:    setting = new();
    endcase
    return setting;
  endfunction

  static function int init_a(int family);
    return (1 << family_setting(family).stages) - 1;
  endfunction

  // INIT_B of a PRN by the rules of section 9
  static function int ca_init_b(int prn);
    int state = 'h3FF;
    repeat (1023 - pa_trk_tb_codes::ca_delay(
        prn
    ))
    state = pa_trk_tb_family::step(state, 'h03A6, 10);
    return state;
  endfunction

  static function int l5_init_b(int prn, bit pilot);
    int state = 'h1FFF;
    repeat (pa_trk_tb_codes::l5_advance(
        prn, pilot
    ))
    state = pa_trk_tb_family::step(state, 'h18ED, 13);
    return state;
  endfunction

  static function int e5a_init_b(int prn, bit pilot);
    return pa_trk_tb_codes::e5a_start(prn, pilot);
  endfunction

  task write_family(input int family, input pa_trk_tb_family setting);
    write_ok(REG_FAMILY + FAMILY_STRIDE * family, setting.word(0));
    write_ok(REG_FAMILY + FAMILY_STRIDE * family + 4, setting.word(1));
  endtask

  task load_families();
    for (int family = FAMILY_CA; family <= FAMILY_E5A; family++)
      write_family(family, family_setting(family));
  endtask

  // ---- Code RAM ----
  task load_bits(input int base, input bit bits[]);
    for (int w = 0; w < (bits.size() + 31) / 32; w++) begin
      bit [31:0] word = '0;
      for (int i = 0; i < 32; i++) if (32 * w + i < bits.size()) word[i] = bits[32*w+i];
      write_ok(REG_CODE + 4 * ((base + w) % CODE_WORDS), word);
    end
  endtask

  // ---- Channels ----
  // Writes all 16 words. Unless `must` is clear, every write must be taken.
  task configure(input int channel, input pa_trk_tb_config cfg, input bit must = 1);
    bit error;
    for (int w = 0; w < CFG_WORDS; w++) begin
      if (must) write_ok(REG_CHANNEL + CHANNEL_STRIDE * channel + 4 * w, cfg.word(w));
      else write(REG_CHANNEL + CHANNEL_STRIDE * channel + 4 * w, cfg.word(w), error);
    end
  endtask

  task command(input bit [ADDR_W-1:0] address, input int channel, output bit accepted,
               output int code);
    bit [31:0] value;
    bit        error;
    write(address, channel, error);
    if (address == REG_START) start_waits = last_waits;
    accepted = !error;
    code     = 0;
    if (error) begin
      read_ok(REG_ERROR, value);
      code = value[3:0];
      error_codes.push_back(code);
    end
  endtask

  task command_ok(input bit [ADDR_W-1:0] address, input int channel);
    bit accepted;
    int code;
    command(address, channel, accepted, code);
    if (!accepted)
      pa_tb_log::error(
          $sformatf("command %h to channel %0d refused with %s", address, channel, error_name(code)
          ));
  endtask

  task start_ok(input int channel);
    command_ok(REG_START, channel);
  endtask

  task stop_ok(input int channel);
    command_ok(REG_STOP, channel);
  endtask

  task stage(input pa_trk_tb_words words);
    write_ok(REG_STAGE_CARR, words.carr_word);
    write_ok(REG_STAGE_RATE, words.code_rate);
    write_ok(REG_STAGE_CTRL, words.control());
  endtask

  task commit_ok(input int channel, input pa_trk_tb_words words);
    stage(words);
    command_ok(REG_COMMIT, channel);
  endtask

  // Command whose access phase should end cycle `at_cycle`. A START may
  // take wait states, so it sets up as many cycles early as the last START
  // took. The caller checks the cycle that it met.
  task command_at(input bit [ADDR_W-1:0] address, input int channel, input longint at_cycle,
                  output bit accepted);
    bit [31:0] ignored;
    bit        error;
    int        early = address == REG_START ? start_waits : 0;
    bus_lock.get(1);
    @(negedge bus.clk);
    if (bus.cycle > at_cycle - 1 - early)
      pa_tb_log::error($sformatf("command for cycle %0d asked at cycle %0d", at_cycle, bus.cycle));
    while (bus.cycle < at_cycle - 1 - early) @(negedge bus.clk);
    transfer_body(1'b1, address, channel, 4'hF, ignored, error);
    bus_lock.put(1);
    accepted = !error;
  endtask

  // ---- Status ----
  task read_pair(input bit [ADDR_W-1:0] address, output bit [47:0] mask);
    bit [31:0] low;
    bit [31:0] high;
    read_ok(address, low);
    read_ok(address + 4, high);
    mask = {high[15:0], low};
  endtask

  // Every state mask, checked by the scoreboard as it is read
  task read_masks();
    bit [47:0] mask;
    for (int state = 0; state < 5; state++) read_pair(REG_IDLE + 8 * state, mask);
  endtask

  task read_lost(output bit [47:0] lost);
    read_pair(REG_LOST, lost);
  endtask

  // ---- Records ----
  task read_record(output bit [31:0] words[RECORD_WORDS]);
    foreach (words[w]) read_ok(REG_RECORD + 4 * w, words[w]);
  endtask

  // Polls STATUS, notes when each record is first seen, then reads, pops
  // and checks it unless the reads are held
  task reader();
    forever begin
      bit [31:0] status;
      int        count;
      if (!reader_on || bus.rst_n !== 1'b1) begin
        reader_busy = 0;
        @(posedge bus.clk);
        continue;
      end
      reader_busy = 1;
      read_ok(REG_STATUS, status);
      count = status[7:0];
      while (known < count) begin
        arrivals.push_back(last_done - 1);
        earliest.push_back(last_poll);
        heads.push_back(known == 0);
        known++;
      end
      last_poll = last_done - 1;
      if (count > 0 && !reader_hold) begin
        bit [31:0] words[RECORD_WORDS];
        read_record(words);
        write_ok(REG_POP, 0);
        popped++;
        known--;
        scoreboard.check_record(words, earliest.pop_front(), arrivals.pop_front(),
                                heads.pop_front());
        if (scoreboard.lost_pending != 0) begin
          bit [47:0] lost;
          read_lost(lost);
          scoreboard.confirm_lost(lost);
        end
      end else begin
        repeat (poll_gap) @(posedge bus.clk);
      end
    end
  endtask

  task stop_reader();
    reader_on = 0;
    while (reader_busy) @(posedge bus.clk);
  endtask

  // Reads records until the model has none left to give and the FIFO is
  // empty, or until `cycles` have passed
  task drain(input longint cycles);
    longint limit = bus.cycle + cycles;
    reader_on = 1;
    while (bus.cycle < limit) begin
      repeat (64) @(posedge bus.clk);
      if (scoreboard.unread() == 0 && known == 0) break;
    end
  endtask

endclass
