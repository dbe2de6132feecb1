// ============================================================================
// pa_mit_tb_spec_pkg.sv : widths, latencies and settings of the specification
// ============================================================================

package pa_mit_tb_spec_pkg;

  // verilog_format: off
  // ---- Ports ----
  localparam int ADDR_W    = 16;
  localparam int NUM_PORTS = 2;
  localparam int ADC_W     = 10;
  localparam int OUT_W     = 4;
  localparam int OUT_MAX   = 7;

  // ---- Strobes and latencies ----
  localparam int STROBE_SPACING  = 5;
  localparam int DELAY_SAMPLES   = 127;
  localparam int INPUT_LATENCY   = 1;
  localparam int BLANK_LATENCY   = 8;
  localparam int NOTCH_LATENCY   = 3;
  localparam int REQUANT_LATENCY = 5;
  localparam int OUTPUT_DELAY    = 27;

  // ---- Stream between the units ----
  localparam int STREAM_W    = 16;
  localparam int STREAM_FRAC = 4;

  // ---- Windows ----
  localparam int MIN_WINDOW  = 10;
  localparam int MAX_WINDOW  = 24;
  localparam int SEQ_W       = 16;
  localparam int FIG_COUNT_W = 32;
  localparam int FIG_POWER_W = 48;

  // ---- Pulse blanker ----
  localparam int ENV_W        = 10;
  localparam int FACTOR_W     = 8;
  localparam int MEAN_SHIFT_W = 4;
  localparam int MEAN_FRAC    = 12;
  localparam int PRE_W        = 7;
  localparam int HOLD_W       = 12;
  localparam int RUN_W        = 16;

  // ---- Notch stages ----
  localparam int NUM_STAGES = 4;
  localparam int MODE_W     = 2;
  localparam int POLE_W     = 3;
  localparam int MIN_POLE   = 2;
  localparam int MAX_POLE   = 7;
  localparam int STEP_W     = 4;
  localparam int LOCK_W     = 16;
  localparam int Z_W        = 18;
  localparam int Z_FRAC     = 16;
  localparam int REMOVED_W  = 48;

  // ---- Requantizer ----
  localparam int GAIN_W      = 13;
  localparam int GAIN_FRAC   = 8;
  localparam int GAIN_MIN    = -2048;
  localparam int GAIN_MAX    = 1023;
  localparam int PERIOD_W    = 4;
  localparam int LOOP_STEP_W = 4;
  localparam int TARGET_W    = 8;
  // verilog_format: on

  // ---- Modes ----
  typedef enum bit [MODE_W-1:0] {
    NOTCH_OFF     = 2'd0,
    NOTCH_MONITOR = 2'd1,
    NOTCH_AUTO    = 2'd2,
    NOTCH_ON      = 2'd3
  } pa_mit_notch_mode_e;

  typedef enum bit [MODE_W-1:0] {
    GAIN_RUN  = 2'd0,
    GAIN_HOLD = 2'd1,
    GAIN_SET  = 2'd2
  } pa_mit_gain_mode_e;

  // ---- Settings of one port ----
  typedef struct packed {
    bit signed [Z_W-1:0] re;
    bit signed [Z_W-1:0] im;
  } pa_mit_z_t;

  typedef struct packed {
    bit                    enable;
    bit                    adaptive;
    bit [MEAN_SHIFT_W-1:0] mean_shift;
    bit [PRE_W-1:0]        pre;
    bit [ENV_W-1:0]        threshold;
    bit [FACTOR_W-1:0]     factor;
    bit [ENV_W-1:0]        mean_start;
    bit [HOLD_W-1:0]       hold;
    bit [RUN_W-1:0]        run_limit;
  } pa_mit_blank_cfg_t;

  typedef struct packed {
    pa_mit_notch_mode_e mode;
    bit                 freeze;
    bit [POLE_W-1:0]    pole;
    bit [STEP_W-1:0]    step;
    bit [LOCK_W-1:0]    lock_on;
    bit [LOCK_W-1:0]    lock_off;
    pa_mit_z_t          z_start;
  } pa_mit_notch_cfg_t;

  typedef struct packed {
    pa_mit_gain_mode_e      mode;
    bit [PERIOD_W-1:0]      period;
    bit [LOOP_STEP_W-1:0]   step;
    bit [TARGET_W-1:0]      target;
    bit signed [GAIN_W-1:0] gain;
  } pa_mit_requant_cfg_t;

  typedef struct packed {
    bit                                 enable;
    pa_mit_blank_cfg_t                  blank;
    pa_mit_notch_cfg_t [NUM_STAGES-1:0] notch;
    pa_mit_requant_cfg_t                requant;
  } pa_mit_port_cfg_t;

  // ---- Window figures ----
  typedef struct packed {
    bit [FIG_COUNT_W-1:0] over;
    bit [FIG_COUNT_W-1:0] full_scale;
    bit [FIG_POWER_W-1:0] power;
    bit [FIG_COUNT_W-1:0] blanked;
    bit [FIG_COUNT_W-1:0] pulses;
  } pa_mit_blank_fig_t;

  typedef struct packed {
    pa_mit_z_t                 z;
    bit [LOCK_W-1:0]           z_mean;
    bit                        locked;
    bit signed [REMOVED_W-1:0] removed;
  } pa_mit_notch_fig_t;

  typedef struct packed {
    bit [FIG_POWER_W-1:0]   power;
    bit [FIG_COUNT_W-1:0]   saturated;
    bit signed [GAIN_W-1:0] gain;
  } pa_mit_requant_fig_t;

endpackage
