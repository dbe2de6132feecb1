// ============================================================================
// pa_mit_ctrl_pkg.sv : mitigation register map and staging word layout
// ============================================================================

package pa_mit_ctrl_pkg;
  import pa_mit_pkg::*;

  // --------------------------------------------------------------------------
  // Pages
  // --------------------------------------------------------------------------
  // Address bits 15:8 pick a page and bits 7:2 a word inside it.
  localparam int PAGE_W = 8;
  localparam int OFFSET_W = 6;

  localparam logic [PAGE_W-1:0] PAGE_GLOBAL = 8'h00;
  localparam logic [PAGE_W-1:0] PAGE_PORT = 8'h01;
  localparam logic [PAGE_W-1:0] PAGE_SNAPSHOT = 8'h04;

  // --------------------------------------------------------------------------
  // Global words
  // --------------------------------------------------------------------------
  localparam logic [OFFSET_W-1:0] WORD_ID = 6'd0;
  localparam logic [OFFSET_W-1:0] WORD_SAMPLE_COUNT = 6'd1;
  localparam logic [OFFSET_W-1:0] WORD_WINDOW = 6'd2;
  localparam logic [OFFSET_W-1:0] WORD_SEQUENCE = 6'd3;
  localparam logic [OFFSET_W-1:0] WORD_IRQ_STATUS = 6'd4;
  localparam logic [OFFSET_W-1:0] WORD_IRQ_ENABLE = 6'd5;

  // --------------------------------------------------------------------------
  // Port page words
  // --------------------------------------------------------------------------
  localparam logic [OFFSET_W-1:0] WORD_APPLY = 6'd0;
  localparam logic [OFFSET_W-1:0] WORD_BUSY = 6'd1;
  localparam logic [OFFSET_W-1:0] WORD_APPLIED_AT = 6'd2;
  localparam logic [OFFSET_W-1:0] WORD_BLANK_LIMIT = 6'd3;
  localparam logic [OFFSET_W-1:0] WORD_CLIP_LIMIT = 6'd4;
  localparam logic [OFFSET_W-1:0] WORD_GAIN = 6'd5;
  localparam logic [OFFSET_W-1:0] WORD_ENABLE = 6'd8;
  localparam logic [OFFSET_W-1:0] WORD_BLANK_CTRL = 6'd9;
  localparam logic [OFFSET_W-1:0] WORD_BLANK_LEVEL = 6'd10;
  localparam logic [OFFSET_W-1:0] WORD_BLANK_MEAN = 6'd11;
  localparam logic [OFFSET_W-1:0] WORD_BLANK_HOLD = 6'd12;
  localparam logic [OFFSET_W-1:0] WORD_REQUANT_CTRL = 6'd13;
  localparam logic [OFFSET_W-1:0] WORD_REQUANT_GAIN = 6'd14;

  // Four words a stage: staged words from 16, live words from 32
  localparam int STAGE_WORDS = 4;
  localparam logic [OFFSET_W-1:0] WORD_NOTCH_BASE = 6'd16;
  localparam logic [OFFSET_W-1:0] WORD_LIVE_BASE = 6'd32;
  localparam logic [1:0] NOTCH_CTRL = 2'd0;
  localparam logic [1:0] NOTCH_LOCK = 2'd1;
  localparam logic [1:0] NOTCH_Z_RE = 2'd2;
  localparam logic [1:0] NOTCH_Z_IM = 2'd3;
  localparam logic [1:0] LIVE_Z_RE = 2'd0;
  localparam logic [1:0] LIVE_Z_IM = 2'd1;
  localparam logic [1:0] LIVE_LOCK = 2'd2;

  // --------------------------------------------------------------------------
  // Snapshot page words
  // --------------------------------------------------------------------------
  localparam logic [OFFSET_W-1:0] WORD_OVER = 6'd0;
  localparam logic [OFFSET_W-1:0] WORD_BLANKED = 6'd1;
  localparam logic [OFFSET_W-1:0] WORD_PULSES = 6'd2;
  localparam logic [OFFSET_W-1:0] WORD_FULL_SCALE = 6'd3;
  localparam logic [OFFSET_W-1:0] WORD_IN_POWER_LO = 6'd4;
  localparam logic [OFFSET_W-1:0] WORD_IN_POWER_HI = 6'd5;
  localparam logic [OFFSET_W-1:0] WORD_OUT_POWER_LO = 6'd8;
  localparam logic [OFFSET_W-1:0] WORD_OUT_POWER_HI = 6'd9;
  localparam logic [OFFSET_W-1:0] WORD_SATURATED = 6'd10;
  localparam logic [OFFSET_W-1:0] WORD_END_GAIN = 6'd11;

  // Eight words a stage from 16
  localparam int SNAP_STAGE_WORDS = 8;
  localparam logic [OFFSET_W-1:0] WORD_SNAP_BASE = 6'd16;
  localparam logic [2:0] SNAP_Z_RE = 3'd0;
  localparam logic [2:0] SNAP_Z_IM = 3'd1;
  localparam logic [2:0] SNAP_Z_MEAN = 3'd2;
  localparam logic [2:0] SNAP_LOCKED = 3'd3;
  localparam logic [2:0] SNAP_REMOVED_LO = 3'd4;
  localparam logic [2:0] SNAP_REMOVED_HI = 3'd5;

  // --------------------------------------------------------------------------
  // Identity and global fields
  // --------------------------------------------------------------------------
  localparam logic [15:0] ID_MAGIC = 16'h504D;
  localparam logic [3:0] ID_VERSION_MAJOR = 4'd0;
  localparam logic [3:0] ID_VERSION_MINOR = 4'd1;

  localparam int WINDOW_RESET = 16;

  // IRQ_STATUS bit positions, with port p's bits at PORT_EVENT_BASE + 4 p
  localparam int IRQ_WINDOW = 0;
  localparam int IRQ_RATE = 1;
  localparam int PORT_EVENT_BASE = 4;
  localparam int PORT_EVENTS = 4;
  localparam int EVENT_LOCK = 0;
  localparam int EVENT_BLANK_HIGH = 1;
  localparam int EVENT_BLANK_LONG = 2;
  localparam int EVENT_CLIP_HIGH = 3;
  localparam int IRQ_W = PORT_EVENT_BASE + NUM_PORTS * PORT_EVENTS;
  localparam logic [IRQ_W-1:0] IRQ_UNUSED = IRQ_W'(((1 << PORT_EVENT_BASE) - 1) & ~((1 << (IRQ_RATE + 1)) - 1));

  // --------------------------------------------------------------------------
  // Staging word fields, lowest bit of each
  // --------------------------------------------------------------------------
  localparam int BLANK_ENABLE_LSB = 0;
  localparam int BLANK_ADAPTIVE_LSB = 1;
  localparam int BLANK_MEAN_SHIFT_LSB = 8;
  localparam int BLANK_PRE_LSB = 16;
  localparam int BLANK_THRESHOLD_LSB = 0;
  localparam int BLANK_FACTOR_LSB = 16;
  localparam int BLANK_MEAN_START_LSB = 0;
  localparam int BLANK_HOLD_LSB = 0;
  localparam int BLANK_RUN_LIMIT_LSB = 16;
  localparam int REQUANT_MODE_LSB = 0;
  localparam int REQUANT_PERIOD_LSB = 8;
  localparam int REQUANT_STEP_LSB = 16;
  localparam int REQUANT_TARGET_LSB = 24;
  localparam int NOTCH_MODE_LSB = 0;
  localparam int NOTCH_FREEZE_LSB = 4;
  localparam int NOTCH_POLE_LSB = 8;
  localparam int NOTCH_STEP_LSB = 16;
  localparam int LOCK_ON_LSB = 0;
  localparam int LOCK_OFF_LSB = 16;

  localparam int MAX_MEAN_SHIFT = MEAN_FRAC;
  localparam logic [1:0] GAIN_MODE_RESERVED = 2'd3;
  localparam logic signed [GAIN_W-1:0] GAIN_LOW = GAIN_W'(GAIN_MIN);
  localparam logic signed [GAIN_W-1:0] GAIN_HIGH = GAIN_W'(GAIN_MAX);

  // --------------------------------------------------------------------------
  // Reset settings
  // --------------------------------------------------------------------------
  // Every field resets to zero except the pole shift, whose zero is illegal.
  function automatic pa_mit_port_cfg_t cfg_reset();
    pa_mit_port_cfg_t cfg;
    cfg = '0;
    for (int j = 0; j < NUM_STAGES; j++) begin
      cfg.notch[j].pole = POLE_W'(MIN_POLE);
    end
    return cfg;
  endfunction

  // --------------------------------------------------------------------------
  // Sign extension of read fields
  // --------------------------------------------------------------------------
  function automatic logic [31:0] extend_z(input logic signed [Z_W-1:0] value);
    return $unsigned(32'(value));
  endfunction

  function automatic logic [31:0] extend_gain(input logic signed [GAIN_W-1:0] value);
    return $unsigned(32'(value));
  endfunction

  // --------------------------------------------------------------------------
  // Staging word access
  // --------------------------------------------------------------------------
  function automatic logic stage_word(input logic [OFFSET_W-1:0] offset);
    return offset >= WORD_NOTCH_BASE && offset < WORD_NOTCH_BASE + OFFSET_W'(NUM_STAGES * STAGE_WORDS);
  endfunction

  function automatic logic staging_word(input logic [OFFSET_W-1:0] offset);
    return stage_word(offset) || (offset >= WORD_ENABLE && offset <= WORD_REQUANT_GAIN);
  endfunction

  // Read-back of one staging word
  function automatic logic [31:0] cfg_read(input pa_mit_port_cfg_t cfg,
                                           input logic [OFFSET_W-1:0] offset);
    logic [31:0] word;
    pa_mit_notch_cfg_t stage;
    stage = cfg.notch[offset[3:2]];
    word  = '0;
    if (stage_word(offset)) begin
      case (offset[1:0])
        NOTCH_CTRL: begin
          word[NOTCH_MODE_LSB+:2]      = stage.mode;
          word[NOTCH_FREEZE_LSB]       = stage.freeze;
          word[NOTCH_POLE_LSB+:POLE_W] = stage.pole;
          word[NOTCH_STEP_LSB+:STEP_W] = stage.step;
        end
        NOTCH_LOCK: begin
          word[LOCK_ON_LSB+:LOCK_W]  = stage.lock_on;
          word[LOCK_OFF_LSB+:LOCK_W] = stage.lock_off;
        end
        NOTCH_Z_RE: word = extend_z(stage.z_start.re);
        NOTCH_Z_IM: word = extend_z(stage.z_start.im);
      endcase
    end else begin
      case (offset)
        WORD_ENABLE:       word[0] = cfg.enable;
        WORD_BLANK_CTRL: begin
          word[BLANK_ENABLE_LSB]                   = cfg.blank.enable;
          word[BLANK_ADAPTIVE_LSB]                 = cfg.blank.adaptive;
          word[BLANK_MEAN_SHIFT_LSB+:MEAN_SHIFT_W] = cfg.blank.mean_shift;
          word[BLANK_PRE_LSB+:PRE_W]               = cfg.blank.pre;
        end
        WORD_BLANK_LEVEL: begin
          word[BLANK_THRESHOLD_LSB+:ENV_W] = cfg.blank.threshold;
          word[BLANK_FACTOR_LSB+:FACTOR_W] = cfg.blank.factor;
        end
        WORD_BLANK_MEAN:   word[BLANK_MEAN_START_LSB+:ENV_W] = cfg.blank.mean_start;
        WORD_BLANK_HOLD: begin
          word[BLANK_HOLD_LSB+:HOLD_W]     = cfg.blank.hold;
          word[BLANK_RUN_LIMIT_LSB+:RUN_W] = cfg.blank.run_limit;
        end
        WORD_REQUANT_CTRL: begin
          word[REQUANT_MODE_LSB+:2]           = cfg.requant.mode;
          word[REQUANT_PERIOD_LSB+:PERIOD_W]  = cfg.requant.period;
          word[REQUANT_STEP_LSB+:LOOP_STEP_W] = cfg.requant.step;
          word[REQUANT_TARGET_LSB+:TARGET_W]  = cfg.requant.target;
        end
        WORD_REQUANT_GAIN: word = extend_gain(cfg.requant.gain);
        default:           word = '0;
      endcase
    end
    return word;
  endfunction

  // Write of one staging word into the settings
  function automatic pa_mit_port_cfg_t cfg_write(
      input pa_mit_port_cfg_t cfg, input logic [OFFSET_W-1:0] offset, input logic [31:0] word);
    pa_mit_port_cfg_t  next;
    pa_mit_notch_cfg_t stage;
    next  = cfg;
    stage = cfg.notch[offset[3:2]];
    if (stage_word(offset)) begin
      case (offset[1:0])
        NOTCH_CTRL: begin
          stage.mode   = pa_mit_notch_mode_e'(word[NOTCH_MODE_LSB+:2]);
          stage.freeze = word[NOTCH_FREEZE_LSB];
          stage.pole   = word[NOTCH_POLE_LSB+:POLE_W];
          stage.step   = word[NOTCH_STEP_LSB+:STEP_W];
        end
        NOTCH_LOCK: begin
          stage.lock_on  = word[LOCK_ON_LSB+:LOCK_W];
          stage.lock_off = word[LOCK_OFF_LSB+:LOCK_W];
        end
        NOTCH_Z_RE: stage.z_start.re = $signed(word[Z_W-1:0]);
        NOTCH_Z_IM: stage.z_start.im = $signed(word[Z_W-1:0]);
      endcase
      next.notch[offset[3:2]] = stage;
    end else begin
      case (offset)
        WORD_ENABLE:       next.enable = word[0];
        WORD_BLANK_CTRL: begin
          next.blank.enable     = word[BLANK_ENABLE_LSB];
          next.blank.adaptive   = word[BLANK_ADAPTIVE_LSB];
          next.blank.mean_shift = word[BLANK_MEAN_SHIFT_LSB+:MEAN_SHIFT_W];
          next.blank.pre        = word[BLANK_PRE_LSB+:PRE_W];
        end
        WORD_BLANK_LEVEL: begin
          next.blank.threshold = word[BLANK_THRESHOLD_LSB+:ENV_W];
          next.blank.factor    = word[BLANK_FACTOR_LSB+:FACTOR_W];
        end
        WORD_BLANK_MEAN:   next.blank.mean_start = word[BLANK_MEAN_START_LSB+:ENV_W];
        WORD_BLANK_HOLD: begin
          next.blank.hold      = word[BLANK_HOLD_LSB+:HOLD_W];
          next.blank.run_limit = word[BLANK_RUN_LIMIT_LSB+:RUN_W];
        end
        WORD_REQUANT_CTRL: begin
          next.requant.mode   = pa_mit_gain_mode_e'(word[REQUANT_MODE_LSB+:2]);
          next.requant.period = word[REQUANT_PERIOD_LSB+:PERIOD_W];
          next.requant.step   = word[REQUANT_STEP_LSB+:LOOP_STEP_W];
          next.requant.target = word[REQUANT_TARGET_LSB+:TARGET_W];
        end
        WORD_REQUANT_GAIN: next.requant.gain = $signed(word[GAIN_W-1:0]);
        default:           next = cfg;
      endcase
    end
    return next;
  endfunction

  // A staging write that puts a field outside its range is refused
  function automatic logic cfg_illegal(input logic [OFFSET_W-1:0] offset, input logic [31:0] word);
    logic signed [GAIN_W-1:0] gain;
    gain = $signed(word[GAIN_W-1:0]);
    if (stage_word(offset)) begin
      return offset[1:0] == NOTCH_CTRL && word[NOTCH_POLE_LSB+:POLE_W] < POLE_W'(MIN_POLE);
    end
    case (offset)
      WORD_BLANK_CTRL:
      return word[BLANK_MEAN_SHIFT_LSB+:MEAN_SHIFT_W] > MEAN_SHIFT_W'(MAX_MEAN_SHIFT);
      WORD_REQUANT_CTRL: return word[REQUANT_MODE_LSB+:2] == GAIN_MODE_RESERVED;
      WORD_REQUANT_GAIN: return gain < GAIN_LOW || gain > GAIN_HIGH;
      default: return 1'b0;
    endcase
  endfunction

endpackage
