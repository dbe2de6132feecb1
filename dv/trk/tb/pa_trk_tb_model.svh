// ============================================================================
// pa_trk_tb_model.svh : transaction-level model of the tracker
// ============================================================================

// ----------------------------------------------------------------------------
// Code families
// ----------------------------------------------------------------------------
class pa_trk_tb_family;
  int stages;
  int taps_a;
  int taps_b;
  int short_a;

  function new(int stages = 0, int taps_a = 0, int taps_b = 0, int short_a = 0);
    this.stages  = stages;
    this.taps_a  = taps_a;
    this.taps_b  = taps_b;
    this.short_a = short_a;
  endfunction

  function bit [31:0] word(int w);
    if (w == 0) return {2'b00, 14'(taps_b), 2'b00, 14'(taps_a)};
    return {2'b00, 14'(short_a), 12'h000, 4'(stages)};
  endfunction

  function void set_word(int w, bit [31:0] value);
    if (w == 0) begin
      taps_a = value[13:0];
      taps_b = value[29:16];
    end else begin
      stages  = value[3:0];
      short_a = value[29:16];
    end
  endfunction

  function pa_trk_tb_family copy();
    pa_trk_tb_family other = new(stages, taps_a, taps_b, short_a);
    return other;
  endfunction

  // One step of a register of `stages` stages with feedback mask `taps`
  static function int step(int state, int taps, int stages);
    int mask = (1 << stages) - 1;
    bit feedback = ^(state & taps & mask);
    return ((state << 1) | feedback) & mask;
  endfunction

  // Chips 0 to length - 1 of the generator code
  function void generate_code(int init_a, int init_b, int length, ref bit chips[]);
    int register_a = init_a & ((1 << stages) - 1);
    int register_b = init_b & ((1 << stages) - 1);
    chips = new[length];
    for (int i = 0; i < length; i++) begin
      chips[i]   = register_a[stages-1] ^ register_b[stages-1];
      register_b = step(register_b, taps_b, stages);
      if (short_a != 0 && (i + 1) % short_a == 0) register_a = init_a & ((1 << stages) - 1);
      else register_a = step(register_a, taps_a, stages);
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Channel configuration
// ----------------------------------------------------------------------------
class pa_trk_tb_comp;
  bit memory;
  int family;
  int base;
  int init_a;
  int init_b;
  int sec_base;
  int sec_len;
  int sec_start;
  int spacing;
endclass

class pa_trk_tb_config;
  bit                   port;
  bit                   data_en;
  bit                   pilot_en;
  bit                   boc;
  bit                   combine;
  int                   rotation;
  int                   code_len;
  int                   n;
  int                   shift;
  int                   tag;
  bit            [31:0] start_sample;
  int                   start_epoch;
  bit            [31:0] code_frac;
  bit            [31:0] carr_frac;
  bit            [31:0] carr_word;
  bit            [31:0] code_rate;
  pa_trk_tb_comp        comp         [NUM_COMPS];

  function new();
    foreach (comp[c]) comp[c] = new();
  endfunction

  // Word w as the register map packs it, with unnamed bits zero
  function bit [31:0] word(int w);
    bit [31:0] value = '0;
    case (w)
      CFG_CTRL: begin
        value[0]     = port;
        value[1]     = data_en;
        value[2]     = pilot_en;
        value[3]     = boc;
        value[4]     = combine;
        value[9:8]   = rotation;
        value[29:16] = code_len;
      end
      CFG_INTERVAL: begin
        value[5:0]   = n;
        value[12:8]  = shift;
        value[19:16] = tag;
      end
      CFG_START:     value = start_sample;
      CFG_EPOCH:     value[15:0] = start_epoch;
      CFG_CODE_FRAC: value = code_frac;
      CFG_CARR_FRAC: value = carr_frac;
      CFG_CARR_WORD: value = carr_word;
      CFG_CODE_RATE: value = code_rate;
      default: begin
        pa_trk_tb_comp component = comp[(w-CFG_COMP)/CFG_COMP_WORDS];
        case ((w - CFG_COMP) % CFG_COMP_WORDS)
          CFG_COMP_CODE: begin
            value[0]     = component.memory;
            value[6:4]   = component.family;
            value[27:16] = component.base;
          end
          CFG_COMP_INIT: begin
            value[13:0]  = component.init_a;
            value[29:16] = component.init_b;
          end
          CFG_COMP_SEC: begin
            value[11:0]  = component.sec_base;
            value[23:16] = component.sec_len;
            value[30:24] = component.sec_start;
          end
          default: value[15:0] = component.spacing;
        endcase
      end
    endcase
    return value;
  endfunction

  function void set_word(int w, bit [31:0] value);
    case (w)
      CFG_CTRL: begin
        port     = value[0];
        data_en  = value[1];
        pilot_en = value[2];
        boc      = value[3];
        combine  = value[4];
        rotation = value[9:8];
        code_len = value[29:16];
      end
      CFG_INTERVAL: begin
        n     = value[5:0];
        shift = value[12:8];
        tag   = value[19:16];
      end
      CFG_START:     start_sample = value;
      CFG_EPOCH:     start_epoch = value[15:0];
      CFG_CODE_FRAC: code_frac = value;
      CFG_CARR_FRAC: carr_frac = value;
      CFG_CARR_WORD: carr_word = value;
      CFG_CODE_RATE: code_rate = value;
      default: begin
        pa_trk_tb_comp component = comp[(w-CFG_COMP)/CFG_COMP_WORDS];
        case ((w - CFG_COMP) % CFG_COMP_WORDS)
          CFG_COMP_CODE: begin
            component.memory = value[0];
            component.family = value[6:4];
            component.base   = value[27:16];
          end
          CFG_COMP_INIT: begin
            component.init_a = value[13:0];
            component.init_b = value[29:16];
          end
          CFG_COMP_SEC: begin
            component.sec_base  = value[11:0];
            component.sec_len   = value[23:16];
            component.sec_start = value[30:24];
          end
          default: component.spacing = value[15:0];
        endcase
      end
    endcase
  endfunction

  function pa_trk_tb_config copy();
    pa_trk_tb_config other = new();
    for (int w = 0; w < CFG_WORDS; w++) other.set_word(w, word(w));
    return other;
  endfunction

  function bit enabled(int c);
    return c == COMP_DATA ? data_en : pilot_en;
  endfunction

  // First START check that fails (section 5.2), or an empty string
  function string illegal(pa_trk_tb_family families[NUM_FAMILIES]);
    if (!data_en && !pilot_en) return "no component";
    if (combine && !(data_en && pilot_en)) return "combining without both components";
    if (code_len < MIN_CODE_LEN || code_len > MAX_CODE_LEN) return "code length";
    if (n < MIN_N || n > MAX_N) return "N";
    if (code_rate >= 32'h8000_0000) return "code rate";
    for (int c = 0; c < NUM_COMPS; c++) begin
      if (!enabled(c)) continue;
      if (comp[c].spacing > 'h8000) return "spacing";
      if (comp[c].sec_len > MAX_SEC_LEN) return "secondary length";
      if (comp[c].sec_len > 0 && comp[c].sec_start >= comp[c].sec_len) return "secondary start";
      if (!comp[c].memory && (families[comp[c].family].stages == 0 ||
                              families[comp[c].family].stages > MAX_STAGES))
        return "family stages";
    end
    return "";
  endfunction
endclass

// ----------------------------------------------------------------------------
// NCO words and commits
// ----------------------------------------------------------------------------
class pa_trk_tb_words;
  bit [31:0] carr_word;
  bit [31:0] code_rate;
  int        n;
  int        shift;
  int        tag;

  function pa_trk_tb_words copy();
    pa_trk_tb_words other = new();
    other.carr_word = carr_word;
    other.code_rate = code_rate;
    other.n         = n;
    other.shift     = shift;
    other.tag       = tag;
    return other;
  endfunction

  // Staged word of N, SHIFT and TAG
  function bit [31:0] control();
    bit [31:0] value = '0;
    value[5:0]   = n;
    value[12:8]  = shift;
    value[19:16] = tag;
    return value;
  endfunction

  function void set_control(bit [31:0] value);
    n     = value[5:0];
    shift = value[12:8];
    tag   = value[19:16];
  endfunction
endclass

class pa_trk_tb_commit;
  longint         stamp;
  longint         cycle;
  pa_trk_tb_words words;
endclass

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------
class pa_trk_tb_record;
  bit     [31:0] words       [RECORD_WORDS];
  longint        raw         [    NUM_SUMS] [2];
  int            channel;
  int            seq;
  longint        last_sample;
  longint        block;
  longint        last_cycle;

  function string describe();
    return $sformatf(
        "channel %0d seq %0d tag %0d sample %0d",
        words[0][5:0],
        words[0][31:16],
        words[0][11:8],
        words[REC_SAMPLE]
    );
  endfunction
endclass

// ----------------------------------------------------------------------------
// Accepted strobes
// ----------------------------------------------------------------------------
// Both ports' samples of every accepted strobe since reset, with the cycle of
// the edge that took it. The index is the sample index n.
class pa_trk_tb_samples;
  byte    sample_i           [NUM_PORTS] [$];
  byte    sample_q           [NUM_PORTS] [$];
  longint edge_cycle         [        $];
  longint ignored;
  longint ignored_last_cycle;

  function new();
    clear();
  endfunction

  function void clear();
    foreach (sample_i[p]) begin
      sample_i[p].delete();
      sample_q[p].delete();
    end
    edge_cycle.delete();
    ignored            = 0;
    ignored_last_cycle = -1;
  endfunction

  function void push(byte i0, byte q0, byte i1, byte q1, longint cycle);
    sample_i[0].push_back(i0);
    sample_q[0].push_back(q0);
    sample_i[1].push_back(i1);
    sample_q[1].push_back(q1);
    edge_cycle.push_back(cycle);
  endfunction

  function longint size();
    return edge_cycle.size();
  endfunction

  // Strobes accepted in cycles before the given one, the sample counter
  function longint count_before(longint cycle);
    longint count = edge_cycle.size();
    while (count > 0 && edge_cycle[count-1] >= cycle) count--;
    return count;
  endfunction

  // Cycle of the last strobe of a block, or -1 while it fills
  function longint full_cycle(longint block);
    longint last = BLOCK_PAIRS * block + BLOCK_PAIRS - 1;
    if (block < 0) return -1;
    if (last >= edge_cycle.size()) return -1;
    return edge_cycle[last];
  endfunction
endclass

// ----------------------------------------------------------------------------
// One run of a channel, from an accepted START
// ----------------------------------------------------------------------------
class pa_trk_tb_life;
  int              channel;
  pa_trk_tb_config cfg;
  longint          stamp;
  longint          start_cycle;
  longint          start_sample;
  bit              missed;
  bit              stopped;
  longint          stop_stamp;
  longint          stop_cycle;
  pa_trk_tb_commit commits        [        $];
  bit              primary        [NUM_COMPS] [];
  bit              secondary      [NUM_COMPS] [];
  bit              generated      [NUM_COMPS];

  // ---- Run state ----
  longint          m;
  longint          code_phase;
  longint          carrier_phase;
  int              chip_index;
  longint          epoch;
  longint          interval_end;
  bit              interval_start;
  pa_trk_tb_words  words;
  longint          sums           [ NUM_SUMS] [2 ];
  bit              acc_sat;
  int              seq;
  pa_trk_tb_record records        [        $];
  int              taken;

  // Records are taken in order by the scoreboard, and `taken` counts them.
  function new(int channel, pa_trk_tb_config cfg, longint stamp, longint cycle,
               pa_trk_tb_family families[NUM_FAMILIES], bit code_ram[]);
    longint    earliest;
    bit [31:0] lead;
    this.channel      = channel;
    this.cfg          = cfg.copy();
    this.stamp        = stamp;
    this.start_cycle  = cycle;
    this.start_sample = cfg.start_sample;
    earliest          = BLOCK_PAIRS * (stamp + 2);
    lead              = 32'(longint'(cfg.start_sample) - earliest);
    missed            = lead[31];
    if (longint'(cfg.start_sample) < earliest && !missed)
      pa_tb_log::error("life: start sample wraps past the counter, which the model does not cover");
    stopped = 0;
    taken   = 0;
    for (int c = 0; c < NUM_COMPS; c++) begin
      pa_trk_tb_comp component = cfg.comp[c];
      generated[c] = !component.memory;
      if (!cfg.enabled(c)) begin
        primary[c]   = new[1];
        secondary[c] = new[0];
        continue;
      end
      if (component.memory) begin
        primary[c] = new[cfg.code_len];
        for (int i = 0; i < cfg.code_len; i++)
        primary[c][i] = code_ram[32*((component.base+i/32)%CODE_WORDS)+i%32];
      end else begin
        families[component.family].generate_code(component.init_a, component.init_b, cfg.code_len,
                                                 primary[c]);
      end
      secondary[c] = new[component.sec_len];
      for (int j = 0; j < component.sec_len; j++)
      secondary[c][j] = code_ram[32*((component.sec_base+j/32)%CODE_WORDS)+j%32];
    end

    // State at S
    m               = 0;
    code_phase      = longint'(cfg.code_frac);
    carrier_phase   = longint'(cfg.carr_frac);
    chip_index      = 0;
    epoch           = 0;
    interval_start  = 1;
    words           = new();
    words.carr_word = cfg.carr_word;
    words.code_rate = cfg.code_rate;
    words.n         = cfg.n;
    words.shift     = cfg.shift;
    words.tag       = cfg.tag;
    seq             = 0;
    clear_sums();
  endfunction

  function void clear_sums();
    foreach (sums[s, p]) sums[s][p] = 0;
    acc_sat = 0;
  endfunction

  // First sample that the channel never processes
  function longint limit();
    if (missed) return start_sample;
    if (stopped) return BLOCK_PAIRS * (stop_stamp + 1);
    return 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // ---- Replica ----
  // Bit of component c at the prompt chip plus `step` (-1, 0 or 1) and
  // fraction `fraction` of that chip
  function bit replica(int c, int step, bit [31:0] fraction);
    int     index = chip_index + step;
    longint chip_epoch = epoch;
    bit     chip;
    bit     second = 0;
    if (index < 0) begin
      index += cfg.code_len;
      chip_epoch--;
    end else if (index >= cfg.code_len) begin
      index -= cfg.code_len;
      chip_epoch++;
    end
    if (chip_epoch < 0 && generated[c]) chip = 0;
    else chip = primary[c][index];
    if (secondary[c].size() > 0) begin
      longint j = (longint'(cfg.comp[c].sec_start) + chip_epoch) % secondary[c].size();
      if (j < 0) j += secondary[c].size();
      second = secondary[c][j];
    end
    return chip ^ second ^ (cfg.boc & fraction[31]);
  endfunction

  // ---- One sample ----
  function void process(byte sample_i, byte sample_q, pa_trk_tb_samples samples);
    int a;
    int cosine;
    int sine;
    int wiped_i;
    int wiped_q;
    longint sample_n = longint'(start_sample) + m;

    // Words in force for a new interval
    if (interval_start) begin
      pa_trk_tb_commit chosen = null;
      foreach (commits[i])
      if (BLOCK_PAIRS * (commits[i].stamp + 1) <= sample_n) chosen = commits[i];
      if (chosen != null) words = chosen.words.copy();
      interval_end   = (epoch + words.n) * cfg.code_len;
      interval_start = 0;
    end

    // Carrier wipe-off
    a = carrier_phase[31:27];
    table_entry(a, cosine, sine);
    wiped_i = sample_i * cosine + sample_q * sine;
    wiped_q = sample_q * cosine - sample_i * sine;

    // Taps
    for (int c = 0; c < NUM_COMPS; c++) begin
      longint offset;
      if (!cfg.enabled(c)) continue;
      offset = longint'(cfg.comp[c].spacing) << 16;
      for (int t = 0; t < NUM_TAPS; t++) begin
        longint position = longint'(code_phase[31:0]) + (t == SUM_EARLY ? offset :
                                                         t == SUM_LATE ? -offset : 0);
        int step = position < 0 ? -1 : position >= 64'h1_0000_0000 ? 1 : 0;
        bit bit_value = replica(c, step, position[31:0]);
        accumulate(NUM_TAPS * c + t, bit_value ? -wiped_i : wiped_i,
                   bit_value ? -wiped_q : wiped_q);
      end
    end

    // NCO step
    code_phase += longint'(words.code_rate);
    carrier_phase += longint'($signed(words.carr_word));
    m++;
    if ((code_phase >>> 32) != ((code_phase - longint'(words.code_rate)) >>> 32)) begin
      chip_index++;
      if (chip_index == cfg.code_len) begin
        chip_index = 0;
        epoch++;
      end
    end

    // Interval end
    if ((code_phase >>> 32) == interval_end) begin
      records.push_back(make_record(sample_n, samples));
      seq            = (seq + 1) % 65536;
      interval_start = 1;
      clear_sums();
    end
  endfunction

  function void accumulate(int index, int value_i, int value_q);
    longint limit_high = (longint'(1) << 29) - 1;
    longint limit_low = -(longint'(1) << 29);
    sums[index][0] += value_i;
    sums[index][1] += value_q;
    for (int p = 0; p < 2; p++) begin
      if (sums[index][p] > limit_high) begin
        sums[index][p] = limit_high;
        acc_sat        = 1;
      end else if (sums[index][p] < limit_low) begin
        sums[index][p] = limit_low;
        acc_sat        = 1;
      end
    end
  endfunction

  // Phasor table of section 4.2
  static function void table_entry(int a, output int cosine, output int sine);
    int cosines[8] = '{15, 14, 13, 12, 10, 7, 4, 1};
    int sines[8] = '{1, 4, 7, 10, 12, 13, 14, 15};
    int quarter = a / 8;
    int index = a % 8;
    cosine = cosines[index];
    sine   = sines[index];
    repeat (quarter) begin
      int turned = -sine;
      sine   = cosine;
      cosine = turned;
    end
  endfunction

  // ---- Record of the interval that ends at sample last_n ----
  function pa_trk_tb_record make_record(longint last_n, pa_trk_tb_samples samples);
    pa_trk_tb_record record = new();
    int              scaled         [NUM_SUMS][2];
    int              data           [NUM_TAPS][2];
    int              combined       [NUM_TAPS][2];
    bit              out_sat = 0;
    bit              comb_sat = 0;
    longint          x = 0;
    bit              sign = 0;

    // Scaling
    for (int s = 0; s < NUM_SUMS; s++) begin
      for (int p = 0; p < 2; p++) begin
        longint value = sums[s][p];
        if (words.shift > 0) value = (value + (longint'(1) << (words.shift - 1))) >>> words.shift;
        if (value > OUT_MAX) begin
          value   = OUT_MAX;
          out_sat = 1;
        end else if (value < -OUT_MAX) begin
          value   = -OUT_MAX;
          out_sat = 1;
        end
        scaled[s][p] = int'(value);
      end
    end

    // Rotation of the data sums
    for (int t = 0; t < NUM_TAPS; t++) begin
      int value_i = scaled[t][0];
      int value_q = scaled[t][1];
      case (cfg.rotation)
        0: begin
          data[t][0] = value_i;
          data[t][1] = value_q;
        end
        1: begin
          data[t][0] = -value_q;
          data[t][1] = value_i;
        end
        2: begin
          data[t][0] = -value_i;
          data[t][1] = -value_q;
        end
        default: begin
          data[t][0] = value_q;
          data[t][1] = -value_i;
        end
      endcase
    end

    // Combining
    foreach (combined[t, p]) combined[t][p] = 0;
    if (cfg.combine) begin
      x = longint'(data[SUM_PROMPT][0]) * scaled[NUM_TAPS+SUM_PROMPT][0] +
          longint'(data[SUM_PROMPT][1]) * scaled[NUM_TAPS+SUM_PROMPT][1];
      sign = x < 0;
      for (int t = 0; t < NUM_TAPS; t++) begin
        for (int p = 0; p < 2; p++) begin
          longint value = longint'(scaled[NUM_TAPS+t][p]) + (sign ? -data[t][p] : data[t][p]);
          if (value > OUT_MAX) begin
            value    = OUT_MAX;
            comb_sat = 1;
          end else if (value < -OUT_MAX) begin
            value    = -OUT_MAX;
            comb_sat = 1;
          end
          combined[t][p] = int'(value);
        end
      end
    end

    // Words
    record.words[REC_HEAD] = {16'(seq), 4'h0, 4'(words.tag), 2'b00, 6'(channel)};
    record.words[REC_FLAGS] = {
      16'(cfg.start_epoch + epoch),
      9'h000,
      cfg.pilot_en,
      cfg.data_en,
      cfg.combine,
      sign,
      comb_sat,
      out_sat,
      acc_sat
    };
    record.words[REC_X] = 32'(x);
    record.words[REC_SAMPLE] = 32'(last_n + 1);
    record.words[REC_CODE_FRAC] = code_phase[31:0];
    record.words[REC_CARR_CYCLES] = 32'(carrier_phase >>> 32);
    record.words[REC_CARR_FRAC] = carrier_phase[31:0];
    for (int t = 0; t < NUM_TAPS; t++) begin
      record.words[REC_DATA+t]     = {16'(data[t][1]), 16'(data[t][0])};
      record.words[REC_PILOT+t]    = {16'(scaled[NUM_TAPS+t][1]), 16'(scaled[NUM_TAPS+t][0])};
      record.words[REC_COMBINED+t] = {16'(combined[t][1]), 16'(combined[t][0])};
    end
    foreach (sums[s, p]) record.raw[s][p] = sums[s][p];
    record.channel     = channel;
    record.seq         = seq;
    record.last_sample = last_n;
    record.block       = last_n / BLOCK_PAIRS;
    record.last_cycle  = samples.edge_cycle[last_n];
    return record;
  endfunction

  // Processes every recorded sample up to the channel's limit
  function void advance(pa_trk_tb_samples samples);
    longint last = samples.size();
    if (limit() < last) last = limit();
    if (missed) return;
    for (longint n = longint'(start_sample) + m; n < last; n++) begin
      byte sample_i = samples.sample_i[cfg.port][n];
      byte sample_q = samples.sample_q[cfg.port][n];
      process(sample_i, sample_q, samples);
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Channel states
// ----------------------------------------------------------------------------
// A set of channel states, bit s for state s of pa_trk_chstate_e
typedef bit [4:0] pa_trk_tb_states;

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
// Holds every life of every channel since reset. A state change that happens
// while a block is processed is not pinned to a cycle, so a state read in
// that window may give either state.
class pa_trk_tb_model;
  pa_trk_tb_samples samples;
  pa_trk_tb_life    lives   [NUM_CHANNELS][$];
  int               settle;

  function new(pa_trk_tb_samples samples);
    this.samples = samples;
    settle       = 1300;
    reset();
  endfunction

  function void reset();
    foreach (lives[c]) lives[c].delete();
  endfunction

  function pa_trk_tb_life current(int channel);
    if (lives[channel].size() == 0) return null;
    return lives[channel][$];
  endfunction

  // ---- Commands ----
  function pa_trk_tb_life start(int channel, pa_trk_tb_config cfg, longint stamp, longint cycle,
                                pa_trk_tb_family families[NUM_FAMILIES], bit code_ram[]);
    pa_trk_tb_life life = new(channel, cfg, stamp, cycle, families, code_ram);
    lives[channel].push_back(life);
    return life;
  endfunction

  function void stop(int channel, longint stamp, longint cycle);
    pa_trk_tb_life life = current(channel);
    life.stopped    = 1;
    life.stop_stamp = stamp;
    life.stop_cycle = cycle;
  endfunction

  function void commit(int channel, pa_trk_tb_words words, longint stamp, longint cycle);
    pa_trk_tb_life   life = current(channel);
    pa_trk_tb_commit entry = new();
    entry.stamp = stamp;
    entry.cycle = cycle;
    entry.words = words.copy();
    life.commits.push_back(entry);
  endfunction

  // ---- States ----
  // 0: the change has not happened by `cycle`, 1: it may have, 2: it has.
  // A change made while block `block` is processed.
  function int change_status(longint block, longint cycle);
    longint full = samples.full_cycle(block);
    if (full < 0 || cycle <= full) return 0;
    if (cycle > full + settle) return 2;
    return 1;
  endfunction

  function pa_trk_tb_states states(int channel, longint cycle);
    pa_trk_tb_life   life = current(channel);
    pa_trk_tb_states set = '0;
    int              status;
    if (life == null) return pa_trk_tb_states'(1 << CH_IDLE);
    if (life.stopped && cycle > life.stop_cycle) begin
      status = change_status(life.stop_stamp + 1, cycle);
      if (status < 2) set[CH_STOPPING] = 1;
      if (status > 0) set[CH_IDLE] = 1;
      return set;
    end
    if (life.missed) begin
      status = change_status(life.stamp + 1, cycle);
      if (status < 2) set[CH_ARMED] = 1;
      if (status > 0) set[CH_MISSED] = 1;
      return set;
    end
    status = change_status(longint'(life.start_sample) / BLOCK_PAIRS, cycle);
    if (status < 2) set[CH_ARMED] = 1;
    if (status > 0) set[CH_RUNNING] = 1;
    return set;
  endfunction

  // ---- Records ----
  function void advance_all();
    foreach (lives[c, l]) lives[c][l].advance(samples);
  endfunction
endclass
