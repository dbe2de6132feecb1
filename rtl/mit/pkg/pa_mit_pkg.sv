// ============================================================================
// pa_mit_pkg.sv : mitigation front end widths, settings and figures
// ============================================================================

package pa_mit_pkg;

  // --------------------------------------------------------------------------
  // Array sizes
  // --------------------------------------------------------------------------
  localparam int NUM_PORTS      = 2;
  localparam int NUM_STAGES     = 4;
  localparam int DELAY_SAMPLES  = 127;
  localparam int DELAY_DEPTH    = 128;
  localparam int STROBE_SPACING = 5;

  // --------------------------------------------------------------------------
  // Pipeline latencies in cycles, strobe in to strobe out
  // --------------------------------------------------------------------------
  // Every unit pads its pipeline to exactly its budget, so the output strobe
  // of the block follows its accepted strobe by OUTPUT_DELAY cycles (D).
  localparam int INPUT_LATENCY   = 1;
  localparam int BLANK_LATENCY   = 8;
  localparam int NOTCH_LATENCY   = 3;
  localparam int REQUANT_LATENCY = 5;
  localparam int OUTPUT_LATENCY  = 1;
  localparam int OUTPUT_DELAY    = INPUT_LATENCY + BLANK_LATENCY + NUM_STAGES * NOTCH_LATENCY
                                 + REQUANT_LATENCY + OUTPUT_LATENCY;

  // --------------------------------------------------------------------------
  // Sample widths
  // --------------------------------------------------------------------------
  // ADC samples are 10-bit two's complement. Between units a sample is
  // STREAM_W bits with STREAM_FRAC fraction bits, so a blanker output is the
  // ADC code shifted left by STREAM_FRAC.
  localparam int ADC_W       = 10;
  localparam int STREAM_W    = 16;
  localparam int STREAM_FRAC = 4;
  localparam int OUT_W       = 4;

  // --------------------------------------------------------------------------
  // Counter and figure widths
  // --------------------------------------------------------------------------
  localparam int COUNT_W        = 32;
  localparam int WINDOW_SHIFT_W = 5;
  localparam int MIN_WINDOW     = 10;
  localparam int MAX_WINDOW     = 24;
  localparam int FIG_COUNT_W    = 32;
  localparam int FIG_POWER_W    = 48;
  localparam int SEQ_W          = 16;

  // --------------------------------------------------------------------------
  // Blanker
  // --------------------------------------------------------------------------
  localparam int ENV_W       = 10;
  localparam int FACTOR_W    = 8;
  localparam int MEAN_FRAC   = 12;
  localparam int MEAN_W      = ENV_W + MEAN_FRAC;
  localparam int MEAN_SHIFT_W = 4;
  localparam int PRE_W       = 7;
  localparam int HOLD_W      = 12;
  localparam int RUN_W       = 16;

  typedef struct packed {
    logic                    enable;
    logic                    adaptive;
    logic [ENV_W-1:0]        threshold;
    logic [FACTOR_W-1:0]     factor;
    logic [ENV_W-1:0]        mean_start;
    logic [MEAN_SHIFT_W-1:0] mean_shift;
    logic [PRE_W-1:0]        pre;
    logic [HOLD_W-1:0]       hold;
    logic [RUN_W-1:0]        run_limit;
  } pa_mit_blank_cfg_t;

  typedef struct packed {
    logic [FIG_COUNT_W-1:0] over;
    logic [FIG_COUNT_W-1:0] blanked;
    logic [FIG_COUNT_W-1:0] pulses;
    logic [FIG_COUNT_W-1:0] full_scale;
    logic [FIG_POWER_W-1:0] power;
  } pa_mit_blank_fig_t;

  // --------------------------------------------------------------------------
  // Notch stages
  // --------------------------------------------------------------------------
  // z is complex with Z_FRAC fraction bits as the host sees it, and carries
  // Z_ACC_FRAC fraction bits inside the stage so that small steps add up.
  localparam int Z_FRAC       = 16;
  localparam int Z_W          = Z_FRAC + 2;
  localparam int Z_ACC_FRAC   = 24;
  localparam int Z_ACC_W      = Z_ACC_FRAC + 2;
  localparam int ZH_W         = Z_FRAC + 1;
  localparam int POLE_W       = 3;
  localparam int MIN_POLE     = 2;
  localparam int MAX_POLE     = 7;
  localparam int STEP_W       = 4;
  localparam int LOCK_W       = 16;
  localparam int LOCK_SHIFT   = 7;
  localparam int REMOVED_W    = 48;
  localparam int F_W          = 24;
  localparam int LEVEL_SHIFT  = 5;
  localparam int LEVEL_W      = 29;
  localparam int NORM_W       = 12;
  localparam int NORM_FRAC    = 8;
  localparam int MIN_EXPONENT = 6;

  typedef enum logic [1:0] {
    NOTCH_OFF     = 2'd0,
    NOTCH_MONITOR = 2'd1,
    NOTCH_AUTO    = 2'd2,
    NOTCH_ON      = 2'd3
  } pa_mit_notch_mode_e;

  typedef struct packed {
    logic signed [Z_W-1:0] re;
    logic signed [Z_W-1:0] im;
  } pa_mit_z_t;

  typedef struct packed {
    pa_mit_notch_mode_e mode;
    logic               freeze;
    logic [POLE_W-1:0]  pole;
    logic [STEP_W-1:0]  step;
    logic [LOCK_W-1:0]  lock_on;
    logic [LOCK_W-1:0]  lock_off;
    pa_mit_z_t          z_start;
  } pa_mit_notch_cfg_t;

  typedef struct packed {
    pa_mit_z_t                    z;
    logic [LOCK_W-1:0]            z_mean;
    logic                         locked;
    logic signed [REMOVED_W-1:0]  removed;
  } pa_mit_notch_fig_t;

  // --------------------------------------------------------------------------
  // Requantizer and gain loop
  // --------------------------------------------------------------------------
  // The gain is held in the log domain, in octaves with GAIN_FRAC fraction
  // bits, from GAIN_MIN (2^-8) to GAIN_MAX (just under 2^4).
  localparam int GAIN_FRAC   = 8;
  localparam int GAIN_W      = 13;
  localparam int GAIN_MIN    = -8 * (1 << GAIN_FRAC);
  localparam int GAIN_MAX    = 4 * (1 << GAIN_FRAC) - 1;
  localparam int TARGET_W    = 8;
  localparam int PERIOD_W    = 4;
  localparam int LOOP_STEP_W = 4;
  localparam int OUT_MAX     = 7;

  typedef enum logic [1:0] {
    GAIN_RUN  = 2'd0,
    GAIN_HOLD = 2'd1,
    GAIN_SET  = 2'd2
  } pa_mit_gain_mode_e;

  typedef struct packed {
    pa_mit_gain_mode_e        mode;
    logic [TARGET_W-1:0]      target;
    logic [PERIOD_W-1:0]      period;
    logic [LOOP_STEP_W-1:0]   step;
    logic signed [GAIN_W-1:0] gain;
  } pa_mit_requant_cfg_t;

  typedef struct packed {
    logic [FIG_POWER_W-1:0]   power;
    logic [FIG_COUNT_W-1:0]   saturated;
    logic signed [GAIN_W-1:0] gain;
  } pa_mit_requant_fig_t;

  // --------------------------------------------------------------------------
  // Port settings
  // --------------------------------------------------------------------------
  // One copy each for staging and pending. The port enable is part of every
  // unit's view, since a disabled unit outputs zeros.
  typedef struct packed {
    logic                                 enable;
    pa_mit_blank_cfg_t                    blank;
    pa_mit_notch_cfg_t [NUM_STAGES-1:0]   notch;
    pa_mit_requant_cfg_t                  requant;
  } pa_mit_port_cfg_t;

endpackage
