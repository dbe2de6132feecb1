// ============================================================================
// pa_frontend_unit.sv : flat-port wrapper of pa_frontend for layout
// ============================================================================
module pa_frontend_unit
  import pa_pkg::*;
#(
    parameter bit BLANKING_EN = 1'b1
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // ADC
    input  logic                                                    adc_valid,
    input  logic signed   [ SAMPLE_W-1:0]                           adc_i,
    input  logic signed   [ SAMPLE_W-1:0]                           adc_q,
    // Schedule
    output logic                                                    sched_sel,
    output logic          [  INDEX_W-1:0]                           sched_sel_index,
    output logic          [  COUNT_W-1:0]                           sched_sel_blanked,
    input  logic                                                    sched_tag_valid,
    input  pa_tag_t                                                 sched_tag,
    input  logic                                                    sched_retune,
    input  pa_retune_t                                              sched_retune_words,
    input  logic                                                    sched_start,
    input  pa_festart_t                                             sched_start_cfg,
    // Configuration
    input  pa_blank_cfg_t                                           cfg_blank_cfg,
    output logic          [  COUNT_W-1:0]                           cfg_blank_count,
    input  logic          [NUM_BANKS-1:0][ MAX_TAPS-1:0][TAP_W-1:0] cfg_taps,
    input  logic          [NUM_BANKS-1:0][TAP_IDX_W-1:0]            cfg_ntaps_m1,
    // Samples
    output logic                                                    samples_valid,
    output pa_sample_t                                              samples_sample
);
  pa_sched_if sched ();
  pa_fecfg_if cfg ();
  pa_sample_if samples ();

  assign sched_sel          = sched.sel;
  assign sched_sel_index    = sched.sel_index;
  assign sched_sel_blanked  = sched.sel_blanked;
  assign sched.tag_valid    = sched_tag_valid;
  assign sched.tag          = sched_tag;
  assign sched.retune       = sched_retune;
  assign sched.retune_words = sched_retune_words;
  assign sched.start        = sched_start;
  assign sched.start_cfg    = sched_start_cfg;

  assign cfg.blank_cfg      = cfg_blank_cfg;
  assign cfg_blank_count    = cfg.blank_count;
  assign cfg.taps           = cfg_taps;
  assign cfg.ntaps_m1       = cfg_ntaps_m1;

  assign samples_valid      = samples.valid;
  assign samples_sample     = samples.sample;

  pa_frontend #(
      .BLANKING_EN(BLANKING_EN)
  ) u_frontend (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .sched    (sched.frontend),
      .cfg      (cfg.frontend),
      .samples  (samples.source)
  );
endmodule
