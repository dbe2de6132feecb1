// ============================================================================
// pa_mit_tb_model.svh : transaction-level model of the mitigation front end
// ============================================================================

// ----------------------------------------------------------------------------
// Stream sample and output strobe
// ----------------------------------------------------------------------------
typedef struct {
  int i;
  int q;
  bit blank;
  bit empty;
  bit apply;
  bit window;
} pa_mit_tb_sample_t;

typedef struct {
  bit             valid;
  longint sample;
  int             i[NUM_PORTS];
  int             q[NUM_PORTS];
  bit             blank[NUM_PORTS];
} pa_mit_tb_output_t;

// ----------------------------------------------------------------------------
// Pulse blanker
// ----------------------------------------------------------------------------
class pa_mit_tb_blank;
  localparam int GAP_NONE = 1 << HOLD_W;
  localparam int RUN_MAX = (1 << RUN_W) - 1;
  localparam int CODE_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int CODE_MIN = -(1 << (ADC_W - 1));
  localparam int LINE_DEPTH = DELAY_SAMPLES + 1;

  // ---- Settings in force at each side ----
  pa_mit_blank_cfg_t                   cfg_in;
  bit                                  enable_in;
  int                                  pre_out;
  int                                  hold_out;
  bit                                  enable_out;

  // ---- Input side ----
  longint                              mean;
  int                                  gap;
  int                                  run;
  bit                                  escape;
  bit                                  run_ended;

  // ---- Delay line and flags ----
  // flags[m] is the effective over flag of the sample that entered m samples
  // before the newest, so flags[DELAY_SAMPLES] belongs to the leaving sample.
  pa_mit_tb_sample_t                   line         [LINE_DEPTH];
  bit                [LINE_DEPTH-1:0]  flags;
  int                                  newest;
  int                                  out_gap;
  bit                                  out_blanked;

  // ---- Immediate loads of the input side, waiting for their first sample ----
  // A second IMMEDIATE APPLY can come before the sample n of the first has
  // been decided, and that sample still takes the first one's settings, so
  // the loads wait in order.
  longint                              load_cycles  [$];
  pa_mit_blank_cfg_t                   load_cfgs    [$];
  bit                                  load_enables [$];

  // ---- Window figures ----
  pa_mit_blank_fig_t                   figures;
  pa_mit_blank_fig_t                   snapshot;
  pa_mit_blank_fig_t                   input_copy;

  function void reset(pa_mit_blank_cfg_t cfg);
    figures      = '0;
    snapshot     = '0;
    input_copy   = '0;
    newest       = 0;
    run_ended    = 0;
    load_cycles.delete();
    load_cfgs.delete();
    load_enables.delete();
    foreach (line[k]) line[k] = '{default: 0};
    load_input(cfg, 0, 1);
    load_output(cfg, 0, 1);
    empty_line();
  endfunction

  // ---- Loads ----
  function void load_input(pa_mit_blank_cfg_t cfg, bit enable, bit immediate);
    bit restart = immediate || !enable || !enable_in;
    cfg_in    = cfg;
    enable_in = enable;
    if (!restart) return;
    mean   = longint'(cfg.mean_start) <<< MEAN_FRAC;
    gap    = GAP_NONE;
    run    = 0;
    escape = 0;
    if (enable) forget_flags();
  endfunction

  function void load_output(pa_mit_blank_cfg_t cfg, bit enable, bit immediate);
    if (immediate || (enable && !enable_out)) out_blanked = 0;
    pre_out    = cfg.pre;
    hold_out   = cfg.hold;
    enable_out = enable;
  endfunction

  // Flags of samples that entered before an enable count as 0
  function void forget_flags();
    flags   = '0;
    out_gap = GAP_NONE;
  endfunction

  // The delay line reads as empty. Window marks stay where they are, and
  // apply marks are dropped.
  function void empty_line();
    foreach (line[k]) begin
      bit window = line[k].window;
      line[k]        = '{default: 0};
      line[k].blank  = 1;
      line[k].empty  = 1;
      line[k].window = window;
    end
    forget_flags();
    out_blanked = 0;
  endfunction

  // ---- Envelope and compare ----
  static function int envelope(int value_i, int value_q);
    int a = value_i < 0 ? -value_i : value_i;
    int b = value_q < 0 ? -value_q : value_q;
    return a > b ? a + (b >>> 1) : b + (a >>> 1);
  endfunction

  // Over the threshold, or over half of it when `half` is set
  function bit over_threshold(int env, bit half = 0);
    if (!cfg_in.enable) return 0;
    if (!cfg_in.adaptive) return (env << half) > int'(cfg_in.threshold);
    return (longint'(env) <<< (4 + MEAN_FRAC + half)) > longint'(cfg_in.factor) * mean;
  endfunction

  function void adapt(int env);
    longint delta = (longint'(env) <<< MEAN_FRAC) - mean;
    mean += delta >>> cfg_in.mean_shift;
  endfunction

  // An immediate load: the output side at once, the input side at the first
  // sample that enters after `cycle`. A sample already inside finishes its
  // decisions with the old settings and leaves empty.
  function void load_immediate(pa_mit_blank_cfg_t cfg, bit enable, longint cycle);
    load_output(cfg, enable, 1);
    empty_line();
    load_cycles.push_back(cycle);
    load_cfgs.push_back(cfg);
    load_enables.push_back(enable);
  endfunction

  // ---- Input side ----
  // Decides one entering sample. `entering` holds the raw ADC codes, and
  // `entry` is the cycle in which it reached the blanker.
  function void take_input(pa_mit_tb_sample_t entering, pa_mit_blank_cfg_t pending_cfg,
                           bit pending_enable, longint entry = 0);
    bit over = 0;
    bit effective = 0;
    bit before_load;
    run_ended = 0;
    while (load_cycles.size() > 0 && load_cycles[0] < entry) begin
      void'(load_cycles.pop_front());
      load_input(load_cfgs.pop_front(), load_enables.pop_front(), 1);
    end
    before_load = load_cycles.size() > 0;
    if (entering.apply && !before_load) load_input(pending_cfg, pending_enable, 0);
    if (!entering.empty && enable_in) begin
      int env = envelope(entering.i, entering.q);
      bit over_half;
      over      = over_threshold(env);
      over_half = over_threshold(env, 1);
      if (escape) begin
        adapt(env);
        run    = 0;
        escape = over_half;
      end else begin
        bit in_window = over || gap <= int'(cfg_in.hold);
        int run_next = in_window ? (run < RUN_MAX ? run + 1 : RUN_MAX) : 0;
        if (cfg_in.run_limit != 0 && run_next >= int'(cfg_in.run_limit)) begin
          adapt(env);
          run       = 0;
          escape    = over_half;
          run_ended = 1;
        end else begin
          if (!over && gap > int'(cfg_in.hold)) adapt(env);
          effective = over;
          run       = run_next;
        end
      end
      gap = effective ? 1 : (gap < GAP_NONE ? gap + 1 : GAP_NONE);
      figures.over += effective;
      if (entering.i == CODE_MIN || entering.i == CODE_MAX || entering.q == CODE_MIN ||
          entering.q == CODE_MAX)
        figures.full_scale += 1;
      figures.power += FIG_POWER_W'(entering.i * entering.i + entering.q * entering.q);
    end
    flags = {flags[LINE_DEPTH-2:0], effective && !before_load};
    newest++;
    line[newest%LINE_DEPTH] = entering;
    if (entering.empty) line[newest%LINE_DEPTH].apply = 0;
    if (before_load) begin
      line[newest%LINE_DEPTH]        = '{default: 0};
      line[newest%LINE_DEPTH].blank  = 1;
      line[newest%LINE_DEPTH].empty  = 1;
      line[newest%LINE_DEPTH].window = entering.window;
    end
    if (entering.window) begin
      input_copy.over       = figures.over;
      input_copy.full_scale = figures.full_scale;
      input_copy.power      = figures.power;
      figures.over          = 0;
      figures.full_scale    = 0;
      figures.power         = 0;
    end
  endfunction

  // Input figures reach the snapshot some cycles after the decision
  function void publish_input();
    snapshot.over       = input_copy.over;
    snapshot.full_scale = input_copy.full_scale;
    snapshot.power      = input_copy.power;
  endfunction

  // ---- Output side ----
  function pa_mit_tb_sample_t take_output(pa_mit_port_cfg_t pending);
    pa_mit_tb_sample_t leaving = line[(newest+1)%LINE_DEPTH];
    pa_mit_tb_sample_t result = leaving;
    bit leaving_flag = flags[DELAY_SAMPLES];
    if (leaving.empty) begin
      result       = '{default: 0};
      result.blank = 1;
      result.empty = 1;
      out_blanked  = 0;
    end else begin
      if (leaving.apply) load_output(pending.blank, pending.enable, 0);
      if (!enable_out) begin
        result.i     = 0;
        result.q     = 0;
        result.blank = 0;
        out_blanked  = 0;
      end else begin
        bit pre_hit = (flags >> (DELAY_SAMPLES - pre_out)) != 0;
        bit hold_hit = out_gap <= hold_out;
        bit blanked = pre_hit || hold_hit;
        if (blanked) begin
          result.i = 0;
          result.q = 0;
          figures.blanked += 1;
          if (!out_blanked) figures.pulses += 1;
        end else begin
          result.i = leaving.i <<< STREAM_FRAC;
          result.q = leaving.q <<< STREAM_FRAC;
        end
        result.blank = blanked;
        out_blanked  = blanked;
      end
    end
    result.window = leaving.window;
    out_gap = leaving_flag ? 1 : (out_gap < GAP_NONE ? out_gap + 1 : GAP_NONE);
    if (leaving.window) begin
      snapshot.blanked = figures.blanked;
      snapshot.pulses  = figures.pulses;
      figures.blanked  = 0;
      figures.pulses   = 0;
    end
    return result;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Notch stage
// ----------------------------------------------------------------------------
// A sample is computed as it leaves the stage. Its frame, the new z, mean
// and lock state, reaches the host-visible values FRAME_CYCLES later.
class pa_mit_tb_notch;
  localparam int FRAME_CYCLES = 5;
  localparam int Y_MAX = (1 << (STREAM_W - 1)) - 1;
  localparam int N_MAX = 2047;
  localparam longint DZ_MAX = (longint'(1) << 25) - 1;
  localparam longint W_MAX = (longint'(1) << 24) - 1;
  localparam longint W_MIN = -((longint'(1) << 24) - 256);
  localparam longint S_LIMIT = (longint'(1) << 32) - (longint'(1) << 16);
  localparam longint REMOVED_MAX = (longint'(1) << (REMOVED_W - 1)) - 1;
  localparam int V_MAX = 65535;
  localparam int MEAN_SHIFT = 7;
  localparam int LEVEL_SHIFT = 5;

  // ---- Settings in force ----
  pa_mit_notch_cfg_t cfg;
  bit                enable;

  // ---- State before the next sample ----
  longint            f_re;
  longint            f_im;
  longint            q_re;
  longint            q_im;
  longint            z1_re;
  longint            z1_im;
  longint            dz1_re;
  longint            dz1_im;
  longint            level;
  longint            mean;
  bit                locked;
  bit                lock_prev;
  bit                lock_prev2;

  // ---- Frame of the last sample, waiting for its cycle ----
  bit                frame_window;
  bit                frame_empty;
  pa_mit_z_t         frame_z;
  bit                frame_locked;
  bit                frame_changed;
  longint            frame_entry;

  // ---- Host-visible values ----
  pa_mit_z_t         live_z;
  bit                live_locked;
  bit                lock_changed;

  // ---- Immediate load waiting for the first sample after it ----
  bit                load_waiting;
  longint            load_cycle;
  pa_mit_notch_cfg_t load_cfg;
  bit                load_enable;

  // ---- Window figures ----
  longint            removed;
  pa_mit_notch_fig_t snapshot;

  // Candidates scaled back by the bound, over every stage
  static longint     scale_backs    = 0;

  function void reset(pa_mit_notch_cfg_t cfg);
    removed      = 0;
    snapshot     = '0;
    enable       = 0;
    load_waiting = 0;
    load_cycle   = -1;
    this.cfg     = cfg;
    start_values();
    lock_prev    = 0;
    lock_prev2   = 0;
    live_z       = z_high(z1_re, z1_im);
    live_locked  = 0;
    lock_changed = 0;
    frame_window = 0;
    frame_empty  = 1;
    frame_entry  = -1;
  endfunction

  function bit running();
    return enable && cfg.mode != NOTCH_OFF;
  endfunction

  // ---- Helpers ----
  static function longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  static function longint shift(longint value, int distance);
    if (distance >= 0) return value <<< distance;
    return value >>> (-distance);
  endfunction

  static function int leading_one(longint value);
    int position = 0;
    while (position < 62 && (longint'(1) << (position + 1)) <= value) position++;
    return position;
  endfunction

  static function pa_mit_z_t z_high(longint re, longint im);
    pa_mit_z_t result;
    result.re = Z_W'(re >>> 8);
    result.im = Z_W'(im >>> 8);
    return result;
  endfunction

  // Bound of a candidate z: clamp, and scale back radially past 1 - 2^-16,
  // by at least a half. size is the squared magnitude of the clamped
  // candidate, 32 fraction bits.
  static function void bound(input longint w_re, input longint w_im, output longint z_re,
                             output longint z_im, output longint size);
    longint high_re;
    longint high_im;
    w_re    = clamp(w_re, W_MIN, W_MAX);
    w_im    = clamp(w_im, W_MIN, W_MAX);
    high_re = w_re >>> 8;
    high_im = w_im >>> 8;
    size    = high_re * high_re + high_im * high_im;
    if (size <= S_LIMIT) begin
      z_re = w_re;
      z_im = w_im;
    end else begin
      int scale = 31 - leading_one(size - S_LIMIT);
      if (scale < 1) scale = 1;
      scale_backs++;
      z_re = shrink(high_re, scale) <<< 8;
      z_im = shrink(high_im, scale) <<< 8;
    end
  endfunction

  // Times 1 - 2^-scale, rounded toward zero
  static function longint shrink(longint value, int scale);
    if (value >= 0) return value - ((value + (longint'(1) << scale) - 1) >>> scale);
    return value - (value >>> scale);
  endfunction

  // Start values of the settings in force
  function void start_values();
    longint size;
    f_re   = 0;
    f_im   = 0;
    q_re   = 0;
    q_im   = 0;
    dz1_re = 0;
    dz1_im = 0;
    level  = 0;
    mean   = 0;
    locked = 0;
    bound(longint'(cfg.z_start.re) <<< 8, longint'(cfg.z_start.im) <<< 8, z1_re, z1_im, size);
  endfunction

  // ---- Loads ----
  // A marked sample loads the pending settings as it enters. Returns 1 when z
  // is loaded from the start z at this sample.
  function bit load_marked(pa_mit_notch_cfg_t next, bit next_enable, output bit clear_next);
    bit was_running = running();
    int pole_before = int'(cfg.pole);
    cfg        = next;
    enable     = next_enable;
    clear_next = 0;
    if (!running()) begin
      start_values();
      return 1;
    end
    if (!was_running) begin
      start_values();
      clear_next = 1;
      return 1;
    end
    q_re  = shift(q_re, int'(cfg.pole) - pole_before);
    q_im  = shift(q_im, int'(cfg.pole) - pole_before);
    level = shift(level, int'(cfg.pole) - pole_before);
    return cfg.freeze;
  endfunction

  // An immediate load: settings and state take their start values before the
  // first sample that enters after `cycle`
  function void load_immediate(pa_mit_notch_cfg_t next, bit next_enable, longint cycle);
    load_waiting = 1;
    load_cycle   = cycle;
    load_cfg     = next;
    load_enable  = next_enable;
  endfunction

  function pa_mit_z_t start_z(pa_mit_notch_cfg_t settings);
    longint re;
    longint im;
    longint size;
    bound(longint'(settings.z_start.re) <<< 8, longint'(settings.z_start.im) <<< 8, re, im, size);
    return z_high(re, im);
  endfunction

  // ---- One sample ----
  // `entry` is the cycle the sample entered the stage, and `emptied` says
  // that it leaves the stage empty because of an immediate load.
  function pa_mit_tb_sample_t take(pa_mit_tb_sample_t value, pa_mit_notch_cfg_t pending_cfg,
                                   bit pending_enable, longint entry, bit emptied);
    pa_mit_tb_sample_t result = value;
    bit                auto_lock = lock_prev2;
    bit                load_z = 0;
    bit                clear_next = 0;
    bit                was_locked;
    longint            qs_re;
    longint            qs_im;
    longint            fn_re;
    longint            fn_im;
    longint            y_re;
    longint            y_im;
    longint            dz_re = 0;
    longint            dz_im = 0;
    longint            z2_re;
    longint            z2_im;
    longint            size;
    longint            level_before;
    int                s;

    if (load_waiting && entry > load_cycle) begin
      load_waiting = 0;
      cfg          = load_cfg;
      enable       = load_enable;
      start_values();
      lock_prev  = 0;
      lock_prev2 = 0;
      auto_lock  = 0;
    end
    frame_entry  = entry;
    frame_window = value.window;
    frame_empty  = value.empty;
    lock_prev2   = lock_prev;
    lock_prev    = locked;
    if (value.empty) begin
      result.apply = 0;
      return result;
    end
    was_locked = locked;
    if (value.apply) load_z = load_marked(pending_cfg, pending_enable, clear_next);

    if (!running()) begin
      locked = 0;
      finish_frame(was_locked, value.window);
      lock_prev = locked;
      if (!enable || value.blank) begin
        result.i = 0;
        result.q = 0;
      end
      if (emptied) result = empty_copy(value);
      return result;
    end

    // Prediction and output
    s     = int'(cfg.pole);
    qs_re = (q_re + (longint'(1) << (s - 1))) >>> s;
    qs_im = (q_im + (longint'(1) << (s - 1))) >>> s;
    if (value.blank) begin
      fn_re = q_re;
      fn_im = q_im;
      y_re  = 0;
      y_im  = 0;
    end else begin
      fn_re = value.i + q_re - qs_re;
      fn_im = value.q + q_im - qs_im;
      y_re  = clamp(value.i - qs_re, -Y_MAX, Y_MAX);
      y_im  = clamp(value.q - qs_im, -Y_MAX, Y_MAX);
    end

    // Level of f, and the step of this sample from the level before it
    level_before = level;
    if (!value.blank)
      level = level - (level >>> LEVEL_SHIFT) + (fn_re < 0 ? -fn_re : fn_re) +
          (fn_im < 0 ? -fn_im : fn_im);
    if (!value.blank && !value.apply && !cfg.freeze) begin
      longint envelope = level_before >>> LEVEL_SHIFT;
      int     e = envelope < 64 ? 6 : leading_one(envelope);
      longint n_re = clamp(shift(f_re, 8 - e), -N_MAX, N_MAX);
      longint n_im = clamp(shift(f_im, 8 - e), -N_MAX, N_MAX);
      longint g_re = y_re * n_re + y_im * n_im;
      longint g_im = y_im * n_re - y_re * n_im;
      int     t = 16 - int'(cfg.step) - e;
      if (t >= 0) begin
        dz_re = g_re <<< t;
        dz_im = g_im <<< t;
      end else begin
        dz_re = (g_re + (longint'(1) << (-t - 1))) >>> (-t);
        dz_im = (g_im + (longint'(1) << (-t - 1))) >>> (-t);
      end
      dz_re = clamp(dz_re, -DZ_MAX, DZ_MAX);
      dz_im = clamp(dz_im, -DZ_MAX, DZ_MAX);
    end

    // z two samples ahead, and the mean of its size
    if (load_z) begin
      bound(longint'(cfg.z_start.re) <<< 8, longint'(cfg.z_start.im) <<< 8, z2_re, z2_im, size);
    end else begin
      bound(z1_re + dz1_re, z1_im + dz1_im, z2_re, z2_im, size);
    end
    mean = mean - (mean >>> MEAN_SHIFT) + ((size >>> 16) > V_MAX ? V_MAX : (size >>> 16));
    if (!locked && (mean >>> MEAN_SHIFT) >= cfg.lock_on) locked = 1;
    else if (locked && (mean >>> MEAN_SHIFT) < cfg.lock_off) locked = 0;

    // Prediction of the next sample
    if (clear_next) begin
      q_re = 0;
      q_im = 0;
    end else begin
      longint h_re = z1_re >>> 8;
      longint h_im = z1_im >>> 8;
      q_re = (h_re * fn_re - h_im * fn_im + (longint'(1) << 15)) >>> 16;
      q_im = (h_re * fn_im + h_im * fn_re + (longint'(1) << 15)) >>> 16;
    end
    f_re   = fn_re;
    f_im   = fn_im;
    z1_re  = z2_re;
    z1_im  = z2_im;
    dz1_re = dz_re;
    dz1_im = dz_im;

    // Power removed, from X - Y and X + Y rounded to whole ADC steps. A
    // sample emptied by an immediate load adds nothing.
    if (!value.blank && !emptied) begin
      removed += ((value.i - y_re + 8) >>> 4) * ((value.i + y_re + 8) >>> 4) +
          ((value.q - y_im + 8) >>> 4) * ((value.q + y_im + 8) >>> 4);
      removed = clamp(removed, -REMOVED_MAX, REMOVED_MAX);
    end
    finish_frame(was_locked, value.window);
    lock_prev = locked;

    // Output
    if (value.blank) begin
      result.i = 0;
      result.q = 0;
    end else if (cfg.mode == NOTCH_ON || (cfg.mode == NOTCH_AUTO && auto_lock)) begin
      result.i = int'(y_re);
      result.q = int'(y_im);
    end
    if (emptied) result = empty_copy(value);
    return result;
  endfunction

  static function pa_mit_tb_sample_t empty_copy(pa_mit_tb_sample_t value);
    pa_mit_tb_sample_t result = '{default: 0};
    result.blank  = 1;
    result.empty  = 1;
    result.window = value.window;
    return result;
  endfunction

  function void finish_frame(bit was_locked, bit window);
    frame_z       = z_high(z1_re, z1_im);
    frame_locked  = locked;
    frame_changed = locked != was_locked;
  endfunction

  // ---- Frame reaching the host-visible values in `cycle` ----
  // A frame of a sample that entered by an immediate load and ends after it
  // is dropped. Its window copy takes the values held in `cycle`: the start
  // values, with the old z until the load's fourth cycle.
  function void publish(longint cycle);
    lock_changed = 0;
    if (frame_entry <= load_cycle && cycle > load_cycle) begin
      if (frame_window) begin
        snapshot.z       = cycle >= load_cycle + 4 ? start_z(load_cfg) : live_z;
        snapshot.z_mean  = '0;
        snapshot.locked  = 0;
        snapshot.removed = REMOVED_W'(removed);
        removed          = 0;
      end
      frame_window = 0;
      return;
    end
    if (!frame_empty) begin
      live_z       = frame_z;
      live_locked  = frame_locked;
      lock_changed = frame_changed;
    end
    if (frame_window) begin
      snapshot.z       = live_z;
      snapshot.z_mean  = LOCK_W'(mean >>> MEAN_SHIFT);
      snapshot.locked  = live_locked;
      snapshot.removed = REMOVED_W'(removed);
      removed          = 0;
    end
    frame_window = 0;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Requantizer and gain loop
// ----------------------------------------------------------------------------
class pa_mit_tb_requant;
  localparam int MANTISSA_FRAC = 15;
  localparam int SUM_LIMIT = 4095;

  static int unsigned  mantissa     [1 << GAIN_FRAC];
  static bit           table_ready                    = 0;

  pa_mit_requant_cfg_t cfg;
  bit                  enable;

  // ---- Gain and loop ----
  // Loop updates waiting to come into force, oldest first. With a period of
  // one sample two of them overlap.
  int                  gain;
  int                  gain_step    [             2];
  int                  gain_wait    [             2];
  int                  gain_pending;
  longint              loop_sum;
  longint              loop_count;
  int                  live_gain;

  // ---- Window figures ----
  pa_mit_requant_fig_t figures;
  pa_mit_requant_fig_t snapshot;
  pa_mit_requant_fig_t copy;

  // m_f = floor(2^15 * 2^(f / 256) + 1/2)
  static function void make_table();
    if (table_ready) return;
    for (int f = 0; f < (1 << GAIN_FRAC); f++)
    mantissa[f] = int'($floor((2.0 ** MANTISSA_FRAC) * (2.0 ** (real'(f) / 256.0)) + 0.5));
    table_ready = 1;
  endfunction

  function void reset(pa_mit_requant_cfg_t cfg);
    make_table();
    figures  = '0;
    snapshot = '0;
    copy     = '0;
    enable   = 0;
    load(cfg, 0, 1);
    live_gain = gain;
  endfunction

  // ---- Loads ----
  function void load(pa_mit_requant_cfg_t cfg, bit enable, bit immediate);
    bit restart = immediate || !enable || !this.enable || cfg.mode == GAIN_SET;
    this.cfg    = cfg;
    this.enable = enable;
    if (restart) gain = int'(cfg.gain);
    gain_pending = 0;
    loop_sum     = 0;
    loop_count   = 0;
  endfunction

  // ---- Log of the loop, in 1/256 octave ----
  static function int lg(longint value);
    int b;
    if (value <= 0) return -256;
    b = 0;
    while ((longint'(1) << (b + 1)) <= value) b++;
    return 256 * b + int'(((value - (longint'(1) << b)) << 8) >> b);
  endfunction

  // ---- One component ----
  function int scale(int x, output longint magnitude, output bit saturated);
    int     octave = gain >>> GAIN_FRAC;
    int     fraction = gain - (octave <<< GAIN_FRAC);
    longint product = longint'(x) * longint'(mantissa[fraction]);
    longint rounded;
    magnitude = (product < 0 ? -product : product) >> (MANTISSA_FRAC - octave);
    rounded   = (magnitude + 8) >> 4;
    saturated = rounded > OUT_MAX;
    if (saturated) rounded = OUT_MAX;
    return x < 0 ? -int'(rounded) : int'(rounded);
  endfunction

  function void end_period();
    longint mean = loop_sum >> cfg.period;
    int     error = lg(longint'(cfg.target)) - lg(mean);
    int     size = error < 0 ? -error : error;
    int     half = cfg.step == 0 ? 0 : 1 << (cfg.step - 1);
    int     delta = (size + half) >> cfg.step;
    gain_step[gain_pending] = error < 0 ? -delta : delta;
    gain_wait[gain_pending] = 2;
    gain_pending++;
    loop_sum   = 0;
    loop_count = 0;
  endfunction

  // ---- One sample ----
  // The sample is scaled as it arrives, and its loop and figure contributions
  // are taken in the cycle before it leaves, unless it leaves empty. A loop
  // update is in force from the second sample after the one that ended its
  // period, whatever the flags of the samples in between.
  pa_mit_tb_sample_t held;
  longint            held_magnitude_i;
  longint            held_magnitude_q;
  bit                held_saturated;

  function pa_mit_tb_sample_t take(pa_mit_tb_sample_t value, pa_mit_requant_cfg_t pending_cfg,
                                   bit pending_enable, bit emptied = 0);
    pa_mit_tb_sample_t result = value;
    if (emptied) value = pa_mit_tb_notch::empty_copy(value);

    // A load on the sample at which a new gain would come into force drops it
    if (value.apply && !value.empty) begin
      load(pending_cfg, pending_enable, 0);
    end else begin
      for (int u = 0; u < gain_pending; u++) gain_wait[u]--;
      if (gain_pending > 0 && gain_wait[0] == 0) begin
        gain = gain + gain_step[0];
        if (gain < GAIN_MIN) gain = GAIN_MIN;
        if (gain > GAIN_MAX) gain = GAIN_MAX;
        gain_step[0] = gain_step[1];
        gain_wait[0] = gain_wait[1];
        gain_pending--;
      end
    end
    if (!value.empty) live_gain = gain;
    held           = value;
    held_saturated = 0;
    if (value.empty) begin
      result       = '{default: 0};
      result.blank = 1;
      result.empty = 1;
    end else if (!enable) begin
      result.i     = 0;
      result.q     = 0;
      result.blank = 0;
    end else if (value.blank) begin
      result.i = 0;
      result.q = 0;
    end else begin
      bit saturated_i;
      bit saturated_q;
      result.i       = scale(value.i, held_magnitude_i, saturated_i);
      result.q       = scale(value.q, held_magnitude_q, saturated_q);
      held_saturated = saturated_i || saturated_q;
    end
    result.window = value.window;
    return result;
  endfunction

  // Contributions and the window copy of the sample taken last
  function void account(bit emptied);
    pa_mit_tb_sample_t value = held;
    if (!emptied && !value.empty && enable && !value.blank) begin
      figures.power += FIG_POWER_W'((longint'(value.i) * value.i + longint'(value.q) * value.q) >>> 8);
      figures.saturated += held_saturated;
      if (cfg.mode == GAIN_RUN) begin
        loop_sum += (held_magnitude_i < SUM_LIMIT ? held_magnitude_i : SUM_LIMIT) +
            (held_magnitude_q < SUM_LIMIT ? held_magnitude_q : SUM_LIMIT);
        loop_count++;
        if (loop_count == (longint'(1) << cfg.period)) end_period();
      end
    end
    if (value.window) begin
      copy.power        = figures.power;
      copy.saturated    = figures.saturated;
      copy.gain         = GAIN_W'(live_gain);
      figures.power     = 0;
      figures.saturated = 0;
    end
  endfunction

  function void publish();
    snapshot = copy;
  endfunction
endclass

// ----------------------------------------------------------------------------
// One port: its chain of units and its settings
// ----------------------------------------------------------------------------
class pa_mit_tb_port;
  pa_mit_tb_blank          blank;
  pa_mit_tb_notch          notch              [NUM_STAGES];
  pa_mit_tb_requant        requant;

  // ---- Registers ----
  pa_mit_port_cfg_t        staging;
  pa_mit_port_cfg_t        pending;
  bit                      busy;
  bit               [31:0] applied_at;
  bit               [31:0] blank_limit;
  bit               [31:0] clip_limit;

  // Limits of the cycle before the last write, for the compare at a window end
  bit               [31:0] blank_limit_before;
  bit               [31:0] clip_limit_before;
  longint                  limit_cycle;

  // An accepted APPLY marks the next accepted strobe
  bit                      mark_waiting;

  function new();
    blank = new();
    foreach (notch[s]) notch[s] = new();
    requant = new();
    reset();
  endfunction

  static function pa_mit_port_cfg_t reset_cfg();
    pa_mit_port_cfg_t cfg = '0;
    foreach (cfg.notch[s]) cfg.notch[s].pole = POLE_W'(MIN_POLE);
    return cfg;
  endfunction

  function void reset();
    staging            = reset_cfg();
    pending            = staging;
    busy               = 0;
    applied_at         = '0;
    blank_limit        = '1;
    clip_limit         = '1;
    blank_limit_before = '1;
    clip_limit_before  = '1;
    limit_cycle        = -1;
    mark_waiting       = 0;
    blank.reset(pending.blank);
    foreach (notch[s]) notch[s].reset(pending.notch[s]);
    requant.reset(pending.requant);
  endfunction

  // Units take an immediate load at the end of its cycle, after the samples
  // that leave them in that cycle
  function void load_immediate(longint cycle);
    blank.load_immediate(pending.blank, pending.enable, cycle);
    foreach (notch[s]) notch[s].load_immediate(pending.notch[s], pending.enable, cycle);
    requant.load(pending.requant, pending.enable, 1);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Block model
// ----------------------------------------------------------------------------
// Accepted strobes enter a ring of strobes in flight. Each step of a strobe
// runs in the cycle in which its effects become visible, so the model state
// after advance(t) is the state of the registers in cycle t. A read that
// completes in cycle c returns the state of cycle c - 1, and a write that
// completes in cycle c takes effect in cycle c + 1.
class pa_mit_tb_model;
  // ---- Steps of a strobe ----
  // Each step runs in the cycle in which its effect is first visible: the
  // counter and SEQUENCE at +1, the blanker's decision (a run reaching L) at
  // +4, its output and snapshots at +9, a notch stage's output as the sample
  // leaves it and its frame five cycles later, GAIN at +22, the requantizer's
  // contributions and copy at +25, its snapshot at +26, the output at +27 and
  // the end of BUSY at +28.
  typedef enum int {
    STEP_ACCEPT,
    STEP_BLANK_IN,
    STEP_BLANK_COPY,
    STEP_BLANK_OUT,
    STEP_NOTCH,
    STEP_NOTCH_FRAME,
    STEP_REQUANT,
    STEP_REQUANT_LEAVE,
    STEP_REQUANT_COPY,
    STEP_OUTPUT,
    STEP_RELEASE
  } step_kind_e;

  localparam int NUM_STEPS = 9 + 2 * NUM_STAGES;
  localparam int FLIGHT_DEPTH = 16;
  localparam int WRITE_DEPTH = 4;
  localparam int EVENT_DEPTH = 32;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  localparam int BLANK_IN_CYCLE = INPUT_LATENCY;
  localparam int BLANK_DECIDE = 4;
  localparam int BLANK_OUT_CYCLE = INPUT_LATENCY + BLANK_LATENCY;
  localparam int REQUANT_IN_CYCLE = BLANK_OUT_CYCLE + NUM_STAGES * NOTCH_LATENCY;
  localparam int REQUANT_OUT_CYCLE = REQUANT_IN_CYCLE + REQUANT_LATENCY;

  // Deferred changes
  typedef enum int {
    EVENT_IRQ,
    EVENT_GAIN,
    EVENT_UNLOCK,
    EVENT_START_Z
  } event_kind_e;

  typedef struct {
    longint      cycle;
    event_kind_e kind;
    int          index;
  } event_t;

  // ---- Register map ----
  localparam bit [ADDR_W-1:0] REG_ID = 16'h0000;
  localparam bit [ADDR_W-1:0] REG_SAMPLE_COUNT = 16'h0004;
  localparam bit [ADDR_W-1:0] REG_WINDOW = 16'h0008;
  localparam bit [ADDR_W-1:0] REG_SEQUENCE = 16'h000C;
  localparam bit [ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam bit [ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam bit [ADDR_W-1:0] PORT_BASE = 16'h0100;
  localparam bit [ADDR_W-1:0] SNAP_BASE = 16'h0400;
  localparam bit [ADDR_W-1:0] PAGE_SIZE = 16'h0100;
  localparam bit [31:0] ID_VALUE = 32'h504D_0142;
  localparam int DEFAULT_WINDOW = 16;

  // Port page offsets
  localparam int OFS_APPLY = 'h00;
  localparam int OFS_BUSY = 'h04;
  localparam int OFS_APPLIED_AT = 'h08;
  localparam int OFS_BLANK_LIMIT = 'h0C;
  localparam int OFS_CLIP_LIMIT = 'h10;
  localparam int OFS_GAIN = 'h14;
  localparam int OFS_ENABLE = 'h20;
  localparam int OFS_BLANK_CTRL = 'h24;
  localparam int OFS_BLANK_LEVEL = 'h28;
  localparam int OFS_BLANK_MEAN = 'h2C;
  localparam int OFS_BLANK_HOLD = 'h30;
  localparam int OFS_REQUANT_CTRL = 'h34;
  localparam int OFS_REQUANT_GAIN = 'h38;
  localparam int OFS_NOTCH = 'h40;
  localparam int OFS_LIVE = 'h80;
  localparam int NOTCH_STRIDE = 'h10;

  // Snapshot page offsets
  localparam int SNAP_OVER = 'h00;
  localparam int SNAP_BLANKED = 'h04;
  localparam int SNAP_PULSES = 'h08;
  localparam int SNAP_FULL_SCALE = 'h0C;
  localparam int SNAP_IN_POWER = 'h10;
  localparam int SNAP_OUT_POWER = 'h20;
  localparam int SNAP_SATURATED = 'h28;
  localparam int SNAP_END_GAIN = 'h2C;
  localparam int SNAP_NOTCH = 'h40;
  localparam int SNAP_STRIDE = 'h20;

  // IRQ_STATUS bits
  localparam int IRQ_WINDOW = 0;
  localparam int IRQ_RATE = 1;
  localparam int IRQ_PORT = 4;
  localparam int IRQ_PORT_STRIDE = 4;
  localparam int IRQ_LOCK = 0;
  localparam int IRQ_BLANK_HIGH = 1;
  localparam int IRQ_BLANK_LONG = 2;
  localparam int IRQ_CLIP_HIGH = 3;
  localparam bit [11:0] IRQ_MASK = 12'hFF3;

  typedef struct {
    longint            accept;
    bit [31:0]         number;
    int                step;
    bit                window;
    int                adc_i[NUM_PORTS];
    int                adc_q[NUM_PORTS];
    bit                apply[NUM_PORTS];
    longint            load_at[NUM_PORTS];
    pa_mit_tb_sample_t value[NUM_PORTS];
  } flight_t;

  typedef struct {
    longint          cycle;
    bit [ADDR_W-1:0] address;
    bit [31:0]       data;
  } write_t;

  int                            step_offset     [   NUM_STEPS];
  step_kind_e                    step_kind       [   NUM_STEPS];
  int                            step_stage      [   NUM_STEPS];
  pa_mit_tb_port                 ports           [   NUM_PORTS];

  // ---- Strobes in flight ----
  flight_t                       flight          [FLIGHT_DEPTH];
  int                            flight_head;
  int                            flight_size;
  longint                        now;
  longint                        next_due;

  // ---- Writes and changes waiting for their cycle ----
  write_t                        writes          [ WRITE_DEPTH];
  int                            write_size;
  event_t                        events          [ EVENT_DEPTH];
  int                            event_size;
  bit                            immediate       [   NUM_PORTS];

  // ---- Strobe acceptance ----
  bit                            any_accepted;
  longint                        last_accept;
  bit                [     31:0] accepted;

  // ---- Registers ----
  bit                [     31:0] sample_count;
  int                            window_shift;
  bit                [SEQ_W-1:0] sequence_number;
  bit                [     11:0] irq_status;
  bit                [     11:0] irq_enable;

  // ---- Output strobe ----
  longint                        output_cycle;
  pa_mit_tb_output_t             output_value;

  // ---- Counts ----
  longint                        windows_closed;
  longint                        applies;
  longint                        refusals;

  function new();
    make_steps();
    foreach (ports[p]) ports[p] = new();
    windows_closed = 0;
    applies        = 0;
    refusals       = 0;
    reset(0);
  endfunction

  function void add_step(inout int index, input step_kind_e kind, input int stage,
                         input int offset);
    step_kind[index]   = kind;
    step_stage[index]  = stage;
    step_offset[index] = offset;
    index++;
  endfunction

  // Steps in the order of their cycles, stable for equal cycles
  function void make_steps();
    int index = 0;
    add_step(index, STEP_ACCEPT, 0, INPUT_LATENCY);
    add_step(index, STEP_BLANK_IN, 0, BLANK_DECIDE);
    add_step(index, STEP_BLANK_COPY, 0, BLANK_OUT_CYCLE);
    add_step(index, STEP_BLANK_OUT, 0, BLANK_OUT_CYCLE);
    for (int s = 0; s < NUM_STAGES; s++) begin
      add_step(index, STEP_NOTCH, s, BLANK_OUT_CYCLE + (s + 1) * NOTCH_LATENCY);
      add_step(index, STEP_NOTCH_FRAME, s,
               BLANK_OUT_CYCLE + (s + 1) * NOTCH_LATENCY + pa_mit_tb_notch::FRAME_CYCLES);
    end
    add_step(index, STEP_REQUANT, 0, REQUANT_IN_CYCLE + 1);
    add_step(index, STEP_REQUANT_LEAVE, 0, REQUANT_OUT_CYCLE - 1);
    add_step(index, STEP_REQUANT_COPY, 0, REQUANT_OUT_CYCLE);
    add_step(index, STEP_OUTPUT, 0, OUTPUT_DELAY);
    add_step(index, STEP_RELEASE, 0, OUTPUT_DELAY + 1);
    for (int i = 1; i < NUM_STEPS; i++) begin
      for (int j = i; j > 0 && step_offset[j-1] > step_offset[j]; j--) begin
        int         offset = step_offset[j];
        step_kind_e kind = step_kind[j];
        int         stage = step_stage[j];
        step_offset[j]   = step_offset[j-1];
        step_kind[j]     = step_kind[j-1];
        step_stage[j]    = step_stage[j-1];
        step_offset[j-1] = offset;
        step_kind[j-1]   = kind;
        step_stage[j-1]  = stage;
      end
    end
  endfunction

  // ---- Reset ----
  // Called for every cycle with rst_n low. irq is low from the first such
  // cycle on, as out_valid is.
  function void reset(longint cycle);
    foreach (ports[p]) ports[p].reset();
    flight_head = 0;
    flight_size = 0;
    write_size  = 0;
    event_size  = 0;
    foreach (immediate[p]) immediate[p] = 0;
    now             = cycle;
    next_due        = NEVER;
    any_accepted    = 0;
    last_accept     = 0;
    accepted        = 0;
    sample_count    = 0;
    window_shift    = DEFAULT_WINDOW;
    sequence_number = 0;
    irq_status      = 0;
    irq_enable      = 0;
    output_cycle    = -1;
  endfunction

  // ==========================================================================
  // Time
  // ==========================================================================
  // Runs every write effect and step due up to and including `cycle`, in
  // cycle order. Writes of a cycle act ahead of the steps of that cycle.
  function void advance(longint cycle);
    while (now < cycle) begin
      longint next = cycle;
      if (write_size > 0 && writes[0].cycle < next) next = writes[0].cycle;
      if (next_due < next) next = next_due;
      for (int e = 0; e < event_size; e++) if (events[e].cycle < next) next = events[e].cycle;
      if (next <= now) next = now + 1;
      now = next;
      while (write_size > 0 && writes[0].cycle == now) begin
        apply_write(writes[0].address, writes[0].data, now);
        for (int w = 1; w < write_size; w++) writes[w-1] = writes[w];
        write_size--;
      end
      run_events(now);
      run_steps(now);
      for (int p = 0; p < NUM_PORTS; p++) if (immediate[p]) finish_immediate(p, now);
    end
  endfunction

  function void schedule(longint cycle, event_kind_e kind, int index);
    if (kind == EVENT_START_Z) begin
      int kept = 0;
      for (int e = 0; e < event_size; e++)
      if (events[e].kind != EVENT_START_Z || events[e].index != index) events[kept++] = events[e];
      event_size = kept;
    end
    if (event_size == EVENT_DEPTH) $fatal(1, "model: too many deferred changes");
    events[event_size].cycle = cycle;
    events[event_size].kind  = kind;
    events[event_size].index = index;
    event_size++;
  endfunction

  function void run_event(event_t event_now, longint cycle);
    int             p = event_now.index / NUM_STAGES;
    pa_mit_tb_notch stage;
    if (event_now.kind == EVENT_UNLOCK || event_now.kind == EVENT_START_Z)
      stage = ports[p].notch[event_now.index%NUM_STAGES];
    case (event_now.kind)
      EVENT_IRQ: irq_status[event_now.index] = 1;
      EVENT_GAIN: ports[event_now.index].requant.live_gain = ports[event_now.index].requant.gain;
      EVENT_UNLOCK: begin
        if (stage.live_locked) begin
          stage.live_locked = 0;
          schedule(cycle + 1, EVENT_IRQ, IRQ_PORT + IRQ_PORT_STRIDE * p + IRQ_LOCK);
        end
      end
      default: stage.live_z = stage.start_z(stage.load_cfg);
    endcase
  endfunction

  function void run_events(longint cycle);
    int kept = 0;
    for (int e = 0; e < event_size; e++) begin
      if (events[e].cycle > cycle) begin
        events[kept++] = events[e];
      end else begin
        run_event(events[e], cycle);
      end
    end
    event_size = kept;
  endfunction

  function void run_steps(longint cycle);
    int slot;
    if (next_due > cycle) return;
    next_due = NEVER;
    slot     = flight_head;
    for (int n = 0; n < flight_size; n++) begin
      while (flight[slot].step < NUM_STEPS &&
             flight[slot].accept + step_offset[flight[slot].step] <= cycle) begin
        run_step(slot, cycle);
      end
      if (flight[slot].step < NUM_STEPS) begin
        longint due = flight[slot].accept + step_offset[flight[slot].step];
        if (due < next_due) next_due = due;
      end
      slot = (slot + 1) % FLIGHT_DEPTH;
    end
    while (flight_size > 0 && flight[flight_head].step >= NUM_STEPS) begin
      flight_head = (flight_head + 1) % FLIGHT_DEPTH;
      flight_size--;
    end
  endfunction

  // ==========================================================================
  // Steps of one strobe
  // ==========================================================================
  function void run_step(int slot, longint cycle);
    int         step = flight[slot].step;
    step_kind_e kind = step_kind[step];
    flight[slot].step++;
    case (kind)
      STEP_ACCEPT: begin
        sample_count++;
        if (flight[slot].window) sequence_number = sequence_number | 1'b1;
      end
      STEP_BLANK_COPY: begin
        if (flight[slot].window) for (int p = 0; p < NUM_PORTS; p++) ports[p].blank.publish_input();
      end
      STEP_REQUANT_COPY: begin
        if (flight[slot].value[0].window)
          for (int p = 0; p < NUM_PORTS; p++) ports[p].requant.publish();
      end
      STEP_OUTPUT: take_output(slot, cycle);
      STEP_RELEASE: begin
        for (int p = 0; p < NUM_PORTS; p++)
        if (flight[slot].value[p].apply && flight[slot].load_at[p] == NEVER) ports[p].busy = 0;
      end
      default:
      for (int p = 0; p < NUM_PORTS; p++) unit_step(slot, p, kind, step_stage[step], cycle);
    endcase
  endfunction

  // A sample leaves a unit empty when an immediate load came before the
  // cycle in which it leaves
  function void unit_step(int slot, int p, step_kind_e kind, int stage_index, longint cycle);
    pa_mit_tb_port     port = ports[p];
    pa_mit_tb_sample_t value = flight[slot].value[p];
    longint            accept = flight[slot].accept;
    longint            load_at = flight[slot].load_at[p];
    int                base = IRQ_PORT + IRQ_PORT_STRIDE * p;
    case (kind)
      STEP_BLANK_IN: begin
        value        = '{default: 0};
        value.i      = flight[slot].adc_i[p];
        value.q      = flight[slot].adc_q[p];
        value.apply  = flight[slot].apply[p];
        value.window = flight[slot].window;
        port.blank.take_input(value, port.pending.blank, port.pending.enable,
                              accept + BLANK_IN_CYCLE);
        if (port.blank.run_ended) schedule(cycle + 1, EVENT_IRQ, base + IRQ_BLANK_LONG);
      end
      STEP_BLANK_OUT: begin
        value = port.blank.take_output(port.pending);
        if (accept + BLANK_OUT_CYCLE > load_at) value = emptied(value);
      end
      STEP_NOTCH: begin
        int entry = BLANK_OUT_CYCLE + stage_index * NOTCH_LATENCY;
        value = port.notch[stage_index].take(
            value,
            port.pending.notch[stage_index],
            port.pending.enable,
            accept + entry,
            accept + entry + NOTCH_LATENCY > load_at
        );
      end
      STEP_NOTCH_FRAME: begin
        pa_mit_tb_notch notch = port.notch[stage_index];
        notch.publish(cycle);
        if (notch.lock_changed) schedule(cycle + 1, EVENT_IRQ, base + IRQ_LOCK);
      end
      STEP_REQUANT: begin
        value = port.requant.take(value, port.pending.requant, port.pending.enable,
                                  accept + REQUANT_OUT_CYCLE > load_at);
      end
      default: port.requant.account(accept + REQUANT_OUT_CYCLE > load_at);
    endcase
    flight[slot].value[p] = value;
  endfunction

  static function pa_mit_tb_sample_t emptied(pa_mit_tb_sample_t value);
    pa_mit_tb_sample_t result = '{default: 0};
    result.blank  = 1;
    result.empty  = 1;
    result.window = value.window;
    return result;
  endfunction

  // The output strobe, and the end of a window as its marked sample leaves
  function void take_output(int slot, longint cycle);
    output_cycle        = cycle;
    output_value.valid  = 1;
    output_value.sample = longint'(flight[slot].number) - DELAY_SAMPLES;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cycle >= flight[slot].load_at[p]) flight[slot].value[p] = emptied(flight[slot].value[p]);
      output_value.i[p]     = flight[slot].value[p].i;
      output_value.q[p]     = flight[slot].value[p].q;
      output_value.blank[p] = flight[slot].value[p].blank;
    end
    if (flight[slot].value[0].window) begin
      windows_closed++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        int        base = IRQ_PORT + IRQ_PORT_STRIDE * p;
        bit [31:0] blank_limit = ports[p].blank_limit;
        bit [31:0] clip_limit = ports[p].clip_limit;
        if (ports[p].limit_cycle == cycle) begin
          blank_limit = ports[p].blank_limit_before;
          clip_limit  = ports[p].clip_limit_before;
        end
        if (ports[p].blank.snapshot.blanked >= blank_limit) set_irq(base + IRQ_BLANK_HIGH, cycle);
        if (ports[p].blank.snapshot.full_scale >= clip_limit) set_irq(base + IRQ_CLIP_HIGH, cycle);
      end
      sequence_number = (sequence_number | 1'b1) + 1'b1;
      set_irq(IRQ_WINDOW, cycle);
    end
  endfunction

  function void set_irq(int bit_index, longint cycle);
    if (cycle <= now) irq_status[bit_index] = 1;
    else schedule(cycle, EVENT_IRQ, bit_index);
  endfunction

  // ==========================================================================
  // Strobes
  // ==========================================================================
  function void strobe(longint cycle, int adc_i[NUM_PORTS], int adc_q[NUM_PORTS]);
    int slot;
    advance(cycle);
    if (any_accepted && cycle - last_accept < STROBE_SPACING) begin
      set_irq(IRQ_RATE, cycle + 1);
      return;
    end
    if (flight_size == FLIGHT_DEPTH) $fatal(1, "model: too many strobes in flight");
    slot = (flight_head + flight_size) % FLIGHT_DEPTH;
    flight_size++;
    flight[slot].accept = cycle;
    flight[slot].number = accepted;
    flight[slot].step = 0;
    flight[slot].window = (accepted & ((32'd1 << window_shift) - 1)) == ((32'd1 << window_shift) - 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      flight[slot].adc_i[p]   = adc_i[p];
      flight[slot].adc_q[p]   = adc_q[p];
      flight[slot].apply[p]   = ports[p].mark_waiting;
      flight[slot].load_at[p] = NEVER;
      flight[slot].value[p]   = '{default: 0};
      ports[p].mark_waiting   = 0;
    end
    if (cycle + step_offset[0] < next_due) next_due = cycle + step_offset[0];
    accepted++;
    last_accept  = cycle;
    any_accepted = 1;
  endfunction

  // ==========================================================================
  // Pins
  // ==========================================================================
  function void output_at(longint cycle, output pa_mit_tb_output_t expected);
    advance(cycle);
    if (output_cycle == cycle) begin
      expected = output_value;
    end else begin
      expected       = '{default: 0};
      expected.valid = 0;
    end
  endfunction

  function bit irq_at(longint cycle);
    advance(cycle);
    return |(irq_status & irq_enable);
  endfunction

  // ==========================================================================
  // Register file
  // ==========================================================================
  function void access (longint cycle, bit write, bit [ADDR_W-1:0] address, bit [31:0] wdata,
                        bit [3:0] strobe, bit [2:0] prot, output bit [31:0] rdata,
                        output bit error);
    bit [ADDR_W-1:0] word = {address[ADDR_W-1:2], 2'b00};
    rdata = '0;
    if (!mapped(word)) begin
      advance(cycle);
      error = 1;
      refusals++;
      return;
    end
    if (!write) begin
      advance(cycle - 1);
      rdata = read_register(word);
      advance(cycle);
      error = 0;
      return;
    end
    advance(cycle);
    error = refused_write(word, wdata);
    if (error) begin
      refusals++;
      return;
    end
    if (write_size == WRITE_DEPTH) $fatal(1, "model: too many writes waiting");
    writes[write_size].cycle   = cycle + 1;
    writes[write_size].address = word;
    writes[write_size].data    = wdata;
    write_size++;
  endfunction

  // ---- Decoding ----
  function bit port_page(bit [ADDR_W-1:0] address, output int p, output int offset);
    p      = 0;
    offset = 0;
    if (address < PORT_BASE || address >= PORT_BASE + NUM_PORTS * PAGE_SIZE) return 0;
    p      = (address - PORT_BASE) / PAGE_SIZE;
    offset = (address - PORT_BASE) % PAGE_SIZE;
    return 1;
  endfunction

  function bit snap_page(bit [ADDR_W-1:0] address, output int p, output int offset);
    p      = 0;
    offset = 0;
    if (address < SNAP_BASE || address >= SNAP_BASE + NUM_PORTS * PAGE_SIZE) return 0;
    p      = (address - SNAP_BASE) / PAGE_SIZE;
    offset = (address - SNAP_BASE) % PAGE_SIZE;
    return 1;
  endfunction

  function bit mapped(bit [ADDR_W-1:0] address);
    int p;
    int offset;
    if (address <= REG_IRQ_ENABLE) return 1;
    if (port_page(address, p, offset)) begin
      if (offset <= OFS_GAIN) return 1;
      if (offset >= OFS_ENABLE && offset <= OFS_REQUANT_GAIN) return 1;
      if (offset >= OFS_NOTCH && offset < OFS_NOTCH + NUM_STAGES * NOTCH_STRIDE) return 1;
      if (offset >= OFS_LIVE && offset < OFS_LIVE + NUM_STAGES * NOTCH_STRIDE)
        return (offset % NOTCH_STRIDE) <= 'h8;
      return 0;
    end
    if (snap_page(address, p, offset)) begin
      if (offset <= SNAP_IN_POWER + 4) return 1;
      if (offset >= SNAP_OUT_POWER && offset <= SNAP_END_GAIN) return 1;
      if (offset >= SNAP_NOTCH && offset < SNAP_NOTCH + NUM_STAGES * SNAP_STRIDE)
        return (offset % SNAP_STRIDE) <= 'h14;
      return 0;
    end
    return 0;
  endfunction

  // ---- Staging fields ----
  function bit refused_write(bit [ADDR_W-1:0] address, bit [31:0] data);
    int p;
    int offset;
    if (address == REG_WINDOW) return data[4:0] < MIN_WINDOW || data[4:0] > MAX_WINDOW;
    if (!port_page(address, p, offset)) return 0;
    if (offset == OFS_APPLY) return !data[0] && ports[p].busy;
    if (offset == OFS_BLANK_CTRL) return data[11:8] > 12;
    if (offset == OFS_REQUANT_CTRL) return data[1:0] > 2;
    if (offset == OFS_REQUANT_GAIN)
      return $signed(data[12:0]) < GAIN_MIN || $signed(data[12:0]) > GAIN_MAX;
    if (offset >= OFS_NOTCH && offset < OFS_LIVE && offset % NOTCH_STRIDE == 0)
      return data[10:8] < MIN_POLE || data[10:8] > MAX_POLE;
    return 0;
  endfunction

  // ---- Writes in the cycle they take effect ----
  function void apply_write(bit [ADDR_W-1:0] address, bit [31:0] data, longint cycle);
    int p;
    int offset;
    case (address)
      REG_WINDOW: window_shift = data[4:0];
      REG_IRQ_STATUS: irq_status &= ~(data[11:0] & IRQ_MASK);
      REG_IRQ_ENABLE: irq_enable = data[11:0] & IRQ_MASK;
      default: ;
    endcase
    if (!port_page(address, p, offset)) return;
    case (offset)
      OFS_APPLY: apply(p, data[0], cycle);
      OFS_BLANK_LIMIT, OFS_CLIP_LIMIT: begin
        ports[p].blank_limit_before = ports[p].blank_limit;
        ports[p].clip_limit_before  = ports[p].clip_limit;
        ports[p].limit_cycle        = cycle;
        if (offset == OFS_BLANK_LIMIT) ports[p].blank_limit = data;
        else ports[p].clip_limit = data;
      end
      default:   write_staging(ports[p].staging, offset, data);
    endcase
  endfunction

  static function void write_staging(ref pa_mit_port_cfg_t cfg, input int offset,
                                     input bit [31:0] data);
    case (offset)
      OFS_ENABLE:       cfg.enable = data[0];
      OFS_BLANK_CTRL: begin
        cfg.blank.enable     = data[0];
        cfg.blank.adaptive   = data[1];
        cfg.blank.mean_shift = data[11:8];
        cfg.blank.pre        = data[22:16];
      end
      OFS_BLANK_LEVEL: begin
        cfg.blank.threshold = data[9:0];
        cfg.blank.factor    = data[23:16];
      end
      OFS_BLANK_MEAN:   cfg.blank.mean_start = data[9:0];
      OFS_BLANK_HOLD: begin
        cfg.blank.hold      = data[11:0];
        cfg.blank.run_limit = data[31:16];
      end
      OFS_REQUANT_CTRL: begin
        cfg.requant.mode   = pa_mit_gain_mode_e'(data[1:0]);
        cfg.requant.period = data[11:8];
        cfg.requant.step   = data[19:16];
        cfg.requant.target = data[31:24];
      end
      OFS_REQUANT_GAIN: cfg.requant.gain = data[12:0];
      default: begin
        if (offset >= OFS_NOTCH && offset < OFS_LIVE) begin
          int s = (offset - OFS_NOTCH) / NOTCH_STRIDE;
          case ((offset - OFS_NOTCH) % NOTCH_STRIDE)
            'h0: begin
              cfg.notch[s].mode   = pa_mit_notch_mode_e'(data[1:0]);
              cfg.notch[s].freeze = data[4];
              cfg.notch[s].pole   = data[10:8];
              cfg.notch[s].step   = data[19:16];
            end
            'h4: begin
              cfg.notch[s].lock_on  = data[15:0];
              cfg.notch[s].lock_off = data[31:16];
            end
            'h8: cfg.notch[s].z_start.re = data[Z_W-1:0];
            default: cfg.notch[s].z_start.im = data[Z_W-1:0];
          endcase
        end
      end
    endcase
  endfunction

  static function bit [31:0] read_staging(pa_mit_port_cfg_t cfg, int offset);
    bit [31:0] value = '0;
    case (offset)
      OFS_ENABLE:       value[0] = cfg.enable;
      OFS_BLANK_CTRL: begin
        value[0]     = cfg.blank.enable;
        value[1]     = cfg.blank.adaptive;
        value[11:8]  = cfg.blank.mean_shift;
        value[22:16] = cfg.blank.pre;
      end
      OFS_BLANK_LEVEL: begin
        value[9:0]   = cfg.blank.threshold;
        value[23:16] = cfg.blank.factor;
      end
      OFS_BLANK_MEAN:   value[9:0] = cfg.blank.mean_start;
      OFS_BLANK_HOLD: begin
        value[11:0]  = cfg.blank.hold;
        value[31:16] = cfg.blank.run_limit;
      end
      OFS_REQUANT_CTRL: begin
        value[1:0]   = cfg.requant.mode;
        value[11:8]  = cfg.requant.period;
        value[19:16] = cfg.requant.step;
        value[31:24] = cfg.requant.target;
      end
      OFS_REQUANT_GAIN: value = 32'(cfg.requant.gain);
      default: begin
        int s = (offset - OFS_NOTCH) / NOTCH_STRIDE;
        case ((offset - OFS_NOTCH) % NOTCH_STRIDE)
          'h0: begin
            value[1:0]   = cfg.notch[s].mode;
            value[4]     = cfg.notch[s].freeze;
            value[10:8]  = cfg.notch[s].pole;
            value[19:16] = cfg.notch[s].step;
          end
          'h4: value = {cfg.notch[s].lock_off, cfg.notch[s].lock_on};
          'h8: value = 32'(cfg.notch[s].z_start.re);
          default: value = 32'(cfg.notch[s].z_start.im);
        endcase
      end
    endcase
    return value;
  endfunction

  // ---- APPLY ----
  // Takes effect in `cycle`, the cycle after the write completed. An
  // immediate load reaches the units at the end of that cycle, after the
  // samples that leave them in it.
  function void apply(int p, bit immediate_load, longint cycle);
    pa_mit_tb_port port = ports[p];
    applies++;
    port.applied_at = accepted;
    if (!immediate_load) begin
      port.pending      = port.staging;
      port.busy         = 1;
      port.mark_waiting = 1;
      return;
    end
    port.busy         = 0;
    port.mark_waiting = 0;
    immediate[p]      = 1;
    for (int n = 0, slot = flight_head; n < flight_size; n++, slot = (slot + 1) % FLIGHT_DEPTH)
    flight[slot].load_at[p] = cycle;
    staged_now[p] = port.staging;
  endfunction

  pa_mit_port_cfg_t staged_now[NUM_PORTS];

  function void finish_immediate(int p, longint cycle);
    pa_mit_tb_port port = ports[p];
    immediate[p] = 0;
    port.pending = staged_now[p];
    for (
        int n = 0, slot = flight_head; n < flight_size; n++, slot = (slot + 1) % FLIGHT_DEPTH
    ) begin
      flight[slot].apply[p]       = 0;
      flight[slot].value[p].apply = 0;
    end
    port.load_immediate(cycle);
    schedule(cycle + 1, EVENT_GAIN, p);
    for (int s = 0; s < NUM_STAGES; s++) begin
      schedule(cycle + 1, EVENT_UNLOCK, p * NUM_STAGES + s);
      schedule(cycle + 4, EVENT_START_Z, p * NUM_STAGES + s);
    end
  endfunction

  // ---- Reads in the cycle before completion ----
  function bit [31:0] read_register(bit [ADDR_W-1:0] address);
    int p;
    int offset;
    case (address)
      REG_ID: return ID_VALUE;
      REG_SAMPLE_COUNT: return sample_count;
      REG_WINDOW: return 32'(window_shift);
      REG_SEQUENCE: return 32'(sequence_number);
      REG_IRQ_STATUS: return 32'(irq_status);
      REG_IRQ_ENABLE: return 32'(irq_enable);
      default: ;
    endcase
    if (port_page(address, p, offset)) return read_port(ports[p], offset);
    if (snap_page(address, p, offset)) return read_snapshot(ports[p], offset);
    return '0;
  endfunction

  function bit [31:0] read_port(pa_mit_tb_port port, int offset);
    case (offset)
      OFS_APPLY: return '0;
      OFS_BUSY: return 32'(port.busy);
      OFS_APPLIED_AT: return port.applied_at;
      OFS_BLANK_LIMIT: return port.blank_limit;
      OFS_CLIP_LIMIT: return port.clip_limit;
      OFS_GAIN: return 32'(port.requant.live_gain);
      default: ;
    endcase
    if (offset >= OFS_LIVE) begin
      pa_mit_tb_notch stage = port.notch[(offset-OFS_LIVE)/NOTCH_STRIDE];
      case ((offset - OFS_LIVE) % NOTCH_STRIDE)
        'h0: return 32'(stage.live_z.re);
        'h4: return 32'(stage.live_z.im);
        default: return 32'(stage.live_locked);
      endcase
    end
    return read_staging(port.staging, offset);
  endfunction

  function bit [31:0] read_snapshot(pa_mit_tb_port port, int offset);
    pa_mit_blank_fig_t   blank = port.blank.snapshot;
    pa_mit_requant_fig_t requant = port.requant.snapshot;
    case (offset)
      SNAP_OVER: return blank.over;
      SNAP_BLANKED: return blank.blanked;
      SNAP_PULSES: return blank.pulses;
      SNAP_FULL_SCALE: return blank.full_scale;
      SNAP_IN_POWER: return blank.power[31:0];
      SNAP_IN_POWER + 4: return 32'(blank.power[FIG_POWER_W-1:32]);
      SNAP_OUT_POWER: return requant.power[31:0];
      SNAP_OUT_POWER + 4: return 32'(requant.power[FIG_POWER_W-1:32]);
      SNAP_SATURATED: return requant.saturated;
      SNAP_END_GAIN: return 32'($signed(requant.gain));
      default: begin
        pa_mit_notch_fig_t figure = port.notch[(offset-SNAP_NOTCH)/SNAP_STRIDE].snapshot;
        case ((offset - SNAP_NOTCH) % SNAP_STRIDE)
          'h00: return 32'(figure.z.re);
          'h04: return 32'(figure.z.im);
          'h08: return 32'(figure.z_mean);
          'h0C: return 32'(figure.locked);
          'h10: return figure.removed[31:0];
          default: return 32'($signed(figure.removed[REMOVED_W-1:32]));
        endcase
      end
    endcase
  endfunction

  // ---- Names for messages ----
  function string register_name(bit [ADDR_W-1:0] address);
    int p;
    int offset;
    if (port_page(address, p, offset)) return $sformatf("port %0d +%02h", p, offset);
    if (snap_page(address, p, offset)) return $sformatf("snapshot %0d +%02h", p, offset);
    case (address)
      REG_ID: return "ID";
      REG_SAMPLE_COUNT: return "SAMPLE_COUNT";
      REG_WINDOW: return "WINDOW";
      REG_SEQUENCE: return "SEQUENCE";
      REG_IRQ_STATUS: return "IRQ_STATUS";
      REG_IRQ_ENABLE: return "IRQ_ENABLE";
      default: return "unmapped";
    endcase
  endfunction
endclass
