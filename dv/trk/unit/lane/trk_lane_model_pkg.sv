// ============================================================================
// trk_lane_model_pkg.sv : reference model of a tracking channel
// ============================================================================

package trk_lane_model_pkg;
  import pa_trk_pkg::*;

  // ==========================================================================
  // Code RAM
  // ==========================================================================
  class code_memory;
    logic [31:0] words[CODE_WORDS];

    function new();
      foreach (words[a]) words[a] = $urandom();
    endfunction

    function bit chip(input int base, input longint index);
      int address;
      address = (base + int'(index / 32)) % CODE_WORDS;
      return words[address][int'(index%32)];
    endfunction

    // Chips of a code from a bit array, 32 a word, from word base on
    function void store_code(input int base, input bit chips[]);
      int address;
      foreach (chips[i]) begin
        address              = (base + i / 32) % CODE_WORDS;
        words[address][i%32] = chips[i];
      end
    endfunction
  endclass

  // ==========================================================================
  // Code generator
  // ==========================================================================
  function automatic logic [LFSR_W-1:0] lfsr_mask(input int stages);
    return LFSR_W'((1 << stages) - 1);
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_step(input logic [LFSR_W-1:0] value,
                                                  input logic [LFSR_W-1:0] taps, input int stages);
    logic [LFSR_W-1:0] mask;
    logic              feedback;
    mask     = lfsr_mask(stages);
    feedback = ^(value & taps & mask);
    return ((value << 1) | LFSR_W'(feedback)) & mask;
  endfunction

  // Chips 0 to length - 1 of a generator code
  function automatic void generate_code(
      input pa_trk_family_t family, input logic [LFSR_W-1:0] init_a,
      input logic [LFSR_W-1:0] init_b, input int length, output bit chips[]);
    logic [LFSR_W-1:0] register_a;
    logic [LFSR_W-1:0] register_b;
    logic [LFSR_W-1:0] start_a;
    int                stages;
    stages     = int'(family.stages);
    start_a    = init_a & lfsr_mask(stages);
    register_a = start_a;
    register_b = init_b & lfsr_mask(stages);
    chips      = new[length];
    for (int i = 0; i < length; i++) begin
      chips[i]   = register_a[stages-1] ^ register_b[stages-1];
      register_a = lfsr_step(register_a, family.taps_a, stages);
      register_b = lfsr_step(register_b, family.taps_b, stages);
      if (family.short_a != 0 && (i + 1) % int'(family.short_a) == 0) register_a = start_a;
    end
  endfunction

  // Register B start value of a GPS C/A code with G2 delay d
  function automatic logic [LFSR_W-1:0] ca_init_b(input int delay);
    logic [LFSR_W-1:0] value;
    value = LFSR_W'(10'h3FF);
    for (int i = 0; i < 1023 - delay; i++) value = lfsr_step(value, LFSR_W'(10'h3A6), 10);
    return value;
  endfunction

  // ==========================================================================
  // Configuration words
  // ==========================================================================
  typedef logic [CFG_WORDS-1:0][31:0] cfg_words_t;

  function automatic cfg_words_t pack_cfg(input pa_trk_cfg_t cfg);
    cfg_words_t words;
    words = '0;
    words[CFG_CTRL] = {
      2'b00,
      cfg.code_len,
      6'd0,
      cfg.rotation,
      3'd0,
      cfg.combine,
      cfg.boc,
      cfg.pilot_en,
      cfg.data_en,
      cfg.port
    };
    words[CFG_INTERVAL] = {12'd0, cfg.tag, 3'd0, cfg.shift, 2'd0, cfg.n};
    words[CFG_START] = cfg.start_sample;
    words[CFG_EPOCH] = {16'd0, cfg.start_epoch};
    words[CFG_CODE_FRAC] = cfg.code_frac;
    words[CFG_CARR_FRAC] = cfg.carr_frac;
    words[CFG_CARR_WORD] = cfg.carr_word;
    words[CFG_CODE_RATE] = cfg.code_rate;
    for (int c = 0; c < NUM_COMPS; c++) begin
      words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_CODE] = {
        4'd0, cfg.comp[c].base, 9'd0, cfg.comp[c].family, 3'd0, cfg.comp[c].memory
      };
      words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_INIT] = {
        2'd0, cfg.comp[c].init_b, 2'd0, cfg.comp[c].init_a
      };
      words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_SEC] = {
        1'b0, cfg.comp[c].sec_start, cfg.comp[c].sec_len, 4'd0, cfg.comp[c].sec_base
      };
      words[CFG_COMP+CFG_COMP_WORDS*c+CFG_COMP_SPACING] = {16'd0, cfg.comp[c].spacing};
    end
    return words;
  endfunction

  // The checks of a START, in the order of the specification
  function automatic bit cfg_legal(input pa_trk_cfg_t cfg,
                                   input pa_trk_family_t families[NUM_FAMILIES]);
    bit enabled[NUM_COMPS];
    enabled[COMP_DATA]  = cfg.data_en;
    enabled[COMP_PILOT] = cfg.pilot_en;
    if (!cfg.data_en && !cfg.pilot_en) return 1'b0;
    if (cfg.combine && !(cfg.data_en && cfg.pilot_en)) return 1'b0;
    if (int'(cfg.code_len) < MIN_CODE_LEN || int'(cfg.code_len) > MAX_CODE_LEN) return 1'b0;
    if (int'(cfg.n) < MIN_N || int'(cfg.n) > MAX_N) return 1'b0;
    if (cfg.code_rate >= RATE_LIMIT) return 1'b0;
    for (int c = 0; c < NUM_COMPS; c++) begin
      if (enabled[c]) begin
        if ({1'b0, cfg.comp[c].spacing} > MAX_SPACING) return 1'b0;
        if (int'(cfg.comp[c].sec_len) > MAX_SEC_LEN) return 1'b0;
        if (cfg.comp[c].sec_len != 0 && {1'b0, cfg.comp[c].sec_start} >= cfg.comp[c].sec_len)
          return 1'b0;
        if (!cfg.comp[c].memory && (int'(families[cfg.comp[c].family].stages) == 0 ||
                                    int'(families[cfg.comp[c].family].stages) > MAX_STAGES))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit words_legal(input pa_trk_words_t words);
    return int'(words.n) >= MIN_N && int'(words.n) <= MAX_N && words.code_rate < RATE_LIMIT;
  endfunction

  // ==========================================================================
  // Carrier table
  // ==========================================================================
  class carrier_table;
    int cos_value[1<<PHASE_W];
    int sin_value[1<<PHASE_W];

    function new();
      real angle;
      for (int a = 0; a < (1 << PHASE_W); a++) begin
        angle        = 2.0 * 3.14159265358979323846 * (real'(a) + 0.5) / 32.0;
        cos_value[a] = $rtoi($floor(15.0 * $cos(angle) + 0.5));
        sin_value[a] = $rtoi($floor(15.0 * $sin(angle) + 0.5));
      end
    endfunction

    // Printed table of the specification and its symmetry
    function int check();
      int expected_cos[8] = '{15, 14, 13, 12, 10, 7, 4, 1};
      int expected_sin[8] = '{1, 4, 7, 10, 12, 13, 14, 15};
      int errors = 0;
      for (int a = 0; a < 8; a++) begin
        if (cos_value[a] != expected_cos[a] || sin_value[a] != expected_sin[a]) errors++;
      end
      for (int a = 0; a < 24; a++) begin
        if (cos_value[a+8] != -sin_value[a] || sin_value[a+8] != cos_value[a]) errors++;
      end
      return errors;
    endfunction
  endclass

  // ==========================================================================
  // Channel
  // ==========================================================================
  typedef enum int {
    MODEL_IDLE,
    MODEL_ARMED,
    MODEL_RUNNING,
    MODEL_MISSED
  } model_state_e;

  typedef struct {
    pa_trk_cmd_e   kind;
    int            stamp;
    pa_trk_cfg_t   cfg;
    pa_trk_words_t words;
  } model_command_t;

  typedef struct {
    pa_trk_dump_t dump;
    int           block;
  } expected_dump_t;

  class channel_model;
    int                         channel;
    code_memory                 code;
    carrier_table               wipe_table;
    pa_trk_family_t             families      [NUM_FAMILIES];
    model_state_e               state;
    model_command_t             commands      [           $];

    // Configuration of the run
    pa_trk_cfg_t                cfg;
    bit                         enabled       [   NUM_COMPS];
    bit                         generated     [          ];
    longint                     code_len;

    // Phases and words
    longint                     chips;
    logic           [NCO_W-1:0] code_frac;
    logic           [     63:0] carrier;
    pa_trk_words_t              words;
    bit                         pending_valid;
    pa_trk_words_t              pending;
    bit                         interval_open;
    longint                     interval_end;
    int                         seq;
    longint                     sums          [    NUM_SUMS] [2];
    bit                         acc_sat;

    // Block in progress and its results
    int                         block;
    int                         start_index;
    bit                         started;
    bit                         missed;
    expected_dump_t             dumps         [           $];
    int                         dump_count;
    int                         sat_count;

    function new(input int channel, input code_memory code, input carrier_table wipe_table);
      this.channel    = channel;
      this.code       = code;
      this.wipe_table = wipe_table;
      state           = MODEL_IDLE;
      start_index     = -1;
      dump_count      = 0;
      sat_count       = 0;
    endfunction

    function void set_families(input pa_trk_family_t families[NUM_FAMILIES]);
      this.families = families;
    endfunction

    // ---- Commands ----
    // Commands arrive in acceptance order with the block that was filling.
    function void accept(input model_command_t command);
      commands.push_back(command);
    endfunction

    function void apply_start(input pa_trk_cfg_t start_cfg, input int load_block);
      logic [31:0] first_allowed;
      bit          chips         [];
      int          length;
      cfg                 = start_cfg;
      enabled[COMP_DATA]  = cfg.data_en;
      enabled[COMP_PILOT] = cfg.pilot_en;
      code_len            = longint'(cfg.code_len);
      length              = int'(cfg.code_len);
      generated           = new[NUM_COMPS * length];
      for (int c = 0; c < NUM_COMPS; c++) begin
        if (enabled[c] && !cfg.comp[c].memory) begin
          generate_code(families[cfg.comp[c].family], cfg.comp[c].init_a, cfg.comp[c].init_b,
                        length, chips);
          for (int i = 0; i < length; i++) generated[c*length+i] = chips[i];
        end
      end
      state         = MODEL_ARMED;
      pending_valid = 1'b0;
      first_allowed = 32'(load_block + 1) << PAIR_W;
      if (32'(cfg.start_sample - first_allowed) >= RATE_LIMIT) begin
        state  = MODEL_MISSED;
        missed = 1'b1;
      end
    endfunction

    function void apply_stop();
      state = MODEL_IDLE;
    endfunction

    function void apply_commit(input pa_trk_words_t commit_words);
      if (state == MODEL_ARMED || state == MODEL_RUNNING) begin
        pending_valid = 1'b1;
        pending       = commit_words;
      end
    endfunction

    // ---- Block ----
    function void clear_block(input int load_block);
      block       = load_block;
      started     = 1'b0;
      missed      = 1'b0;
      start_index = -1;
    endfunction

    function void prepare_block();
      logic [31:0] offset;
      if (state == MODEL_ARMED) begin
        offset = cfg.start_sample - (32'(block) << PAIR_W);
        if (offset < BLOCK_PAIRS) start_index = int'(offset);
      end
    endfunction

    // Every command stamped before this block applies before its first
    // sample.
    function void begin_block(input int load_block);
      model_command_t command;
      clear_block(load_block);
      while (commands.size() > 0 && commands[0].stamp <= load_block - 1) begin
        command = commands.pop_front();
        case (command.kind)
          CMD_START:  apply_start(command.cfg, load_block);
          CMD_STOP:   apply_stop();
          CMD_COMMIT: apply_commit(command.words);
          default:    ;
        endcase
      end
      prepare_block();
    endfunction

    // ---- Samples ----
    function void start_channel();
      chips = 0;
      code_frac = cfg.code_frac;
      carrier = {32'd0, cfg.carr_frac};
      words = '{
          carr_word: cfg.carr_word,
          code_rate: cfg.code_rate,
          n: cfg.n,
          shift: cfg.shift,
          tag: cfg.tag
      };
      seq = 0;
      interval_open = 1'b0;
      clear_sums();
      state   = MODEL_RUNNING;
      started = 1'b1;
    endfunction

    function void clear_sums();
      foreach (sums[s, p]) sums[s][p] = 0;
      acc_sat = 1'b0;
    endfunction

    // A commit waits for the first sample of an interval, which may lie in
    // the block after the one that ended the previous interval.
    function void open_interval();
      if (pending_valid) begin
        words         = pending;
        pending_valid = 1'b0;
      end
      interval_end  = chips + longint'(words.n) * code_len;
      interval_open = 1'b1;
    endfunction

    function bit replica(input int comp, input longint chip_count,
                         input logic [NCO_W-1:0] fraction);
      longint epoch;
      longint index;
      longint sec_index;
      longint position;
      bit     primary;
      bit     secondary;
      if (chip_count < 0) begin
        epoch = -1;
        index = code_len - 1;
      end else begin
        epoch = chip_count / code_len;
        index = chip_count - epoch * code_len;
      end
      if (cfg.comp[comp].memory) begin
        primary = code.chip(int'(cfg.comp[comp].base), index);
      end else begin
        primary  = 1'b0;
        position = longint'(comp) * code_len + index;
        if (chip_count >= 0) primary = generated[position];
      end
      secondary = 1'b0;
      if (cfg.comp[comp].sec_len != 0) begin
        sec_index = (longint'(cfg.comp[comp].sec_start) + epoch) % longint'(cfg.comp[comp].sec_len);
        if (sec_index < 0) sec_index += longint'(cfg.comp[comp].sec_len);
        secondary = code.chip(int'(cfg.comp[comp].sec_base), sec_index);
      end
      return primary ^ secondary ^ (cfg.boc & fraction[NCO_W-1]);
    endfunction

    function void accumulate(input int sum, input bit negate, input int wiped_i, input int wiped_q);
      longint value[2];
      value[0] = negate ? sums[sum][0] - longint'(wiped_i) : sums[sum][0] + longint'(wiped_i);
      value[1] = negate ? sums[sum][1] - longint'(wiped_q) : sums[sum][1] + longint'(wiped_q);
      for (int p = 0; p < 2; p++) begin
        if (value[p] > longint'(ACC_MAX)) begin
          value[p] = longint'(ACC_MAX);
          acc_sat  = 1'b1;
        end else if (value[p] < longint'(ACC_MIN)) begin
          value[p] = longint'(ACC_MIN);
          acc_sat  = 1'b1;
        end
        sums[sum][p] = value[p];
      end
    endfunction

    function void process(input int index, input pa_trk_pair_t pair);
      int                 sample_i;
      int                 sample_q;
      int                 phase;
      int                 wiped_i;
      int                 wiped_q;
      longint             offset;
      longint             position;
      longint             tap_chips;
      logic   [NCO_W-1:0] tap_fraction;
      logic   [  NCO_W:0] code_step;
      logic   [     63:0] carrier_step;

      if (state == MODEL_ARMED && index == start_index) start_channel();
      if (state != MODEL_RUNNING) return;
      if (!interval_open) open_interval();

      // Wipe-off
      sample_i = int'(pair[cfg.port].i);
      sample_q = int'(pair[cfg.port].q);
      phase    = int'(carrier[NCO_W-1:NCO_W-PHASE_W]);
      wiped_i  = sample_i * wipe_table.cos_value[phase] + sample_q * wipe_table.sin_value[phase];
      wiped_q  = sample_q * wipe_table.cos_value[phase] - sample_i * wipe_table.sin_value[phase];

      // Taps
      for (int c = 0; c < NUM_COMPS; c++) begin
        if (enabled[c]) begin
          for (int t = 0; t < NUM_TAPS; t++) begin
            offset       = longint'(cfg.comp[c].spacing) << 16;
            offset       = (t == SUM_EARLY) ? offset : (t == SUM_LATE) ? -offset : 0;
            position     = longint'(code_frac) + offset;
            tap_chips    = chips + (position >>> 32);
            tap_fraction = position[NCO_W-1:0];
            accumulate(c * NUM_TAPS + t, replica(c, tap_chips, tap_fraction), wiped_i, wiped_q);
          end
        end
      end

      // NCO step
      code_step    = {1'b0, code_frac} + {1'b0, words.code_rate};
      code_frac    = code_step[NCO_W-1:0];
      chips        = chips + longint'(code_step[NCO_W]);
      carrier_step = {{32{words.carr_word[NCO_W-1]}}, words.carr_word};
      carrier      = carrier + carrier_step;

      if (chips >= interval_end) end_interval(index);
    endfunction

    function void end_interval(input int index);
      expected_dump_t expected;
      pa_trk_dump_t   dump;
      dump                   = '0;
      dump.channel           = CHANNEL_W'(channel);
      dump.seq               = SEQ_W'(seq);
      dump.tag               = words.tag;
      dump.shift             = words.shift;
      dump.rotation          = cfg.rotation;
      dump.combine           = cfg.combine;
      dump.data_en           = cfg.data_en;
      dump.pilot_en          = cfg.pilot_en;
      dump.acc_sat           = acc_sat;
      dump.stamp.sample      = (32'(block) << PAIR_W) + 32'(index) + 32'd1;
      dump.stamp.code_frac   = code_frac;
      dump.stamp.carr_cycles = carrier[63:32];
      dump.stamp.carr_frac   = carrier[31:0];
      dump.stamp.epoch       = cfg.start_epoch + EPOCH_W'(interval_end / code_len);
      for (int s = 0; s < NUM_SUMS; s++) begin
        dump.sums[s].i = ACC_W'(sums[s][0]);
        dump.sums[s].q = ACC_W'(sums[s][1]);
      end
      expected.dump  = dump;
      expected.block = block;
      dumps.push_back(expected);
      dump_count++;
      if (acc_sat) sat_count++;
      seq           = (seq + 1) % (1 << SEQ_W);
      interval_open = 1'b0;
      clear_sums();
    endfunction
  endclass

endpackage
