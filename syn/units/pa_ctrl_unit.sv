// ============================================================================
// pa_ctrl_unit.sv : flat-port wrapper of pa_ctrl for layout
// ============================================================================
module pa_ctrl_unit
  import pa_pkg::*;
#(
    parameter bit PORT1_EN      = 1'b1,
    parameter bit BOC_DIRECT_EN = 1'b1,
    parameter bit BLANKING_EN   = 1'b1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // APB4 completer
    input  logic                                                      apb_psel,
    input  logic                                                      apb_penable,
    input  logic                                                      apb_pwrite,
    input  logic          [     ADDR_W-1:0]                           apb_paddr,
    input  logic          [           31:0]                           apb_pwdata,
    input  logic          [            3:0]                           apb_pstrb,
    input  logic          [            2:0]                           apb_pprot,
    output logic                                                      apb_pready,
    output logic          [           31:0]                           apb_prdata,
    output logic                                                      apb_pslverr,
    // Schedule of port 0
    input  logic                                                      sched0_sel,
    input  logic          [    INDEX_W-1:0]                           sched0_sel_index,
    input  logic          [    COUNT_W-1:0]                           sched0_sel_blanked,
    output logic                                                      sched0_tag_valid,
    output pa_tag_t                                                   sched0_tag,
    output logic                                                      sched0_retune,
    output pa_retune_t                                                sched0_retune_words,
    output logic                                                      sched0_start,
    output pa_festart_t                                               sched0_start_cfg,
    // Schedule of port 1
    input  logic                                                      sched1_sel,
    input  logic          [    INDEX_W-1:0]                           sched1_sel_index,
    input  logic          [    COUNT_W-1:0]                           sched1_sel_blanked,
    output logic                                                      sched1_tag_valid,
    output pa_tag_t                                                   sched1_tag,
    output logic                                                      sched1_retune,
    output pa_retune_t                                                sched1_retune_words,
    output logic                                                      sched1_start,
    output pa_festart_t                                               sched1_start_cfg,
    // Front-end configuration of port 0
    output pa_blank_cfg_t                                             fecfg0_blank_cfg,
    input  logic          [    COUNT_W-1:0]                           fecfg0_blank_count,
    output logic          [  NUM_BANKS-1:0][ MAX_TAPS-1:0][TAP_W-1:0] fecfg0_taps,
    output logic          [  NUM_BANKS-1:0][TAP_IDX_W-1:0]            fecfg0_ntaps_m1,
    // Front-end configuration of port 1
    output pa_blank_cfg_t                                             fecfg1_blank_cfg,
    input  logic          [    COUNT_W-1:0]                           fecfg1_blank_count,
    output logic          [  NUM_BANKS-1:0][ MAX_TAPS-1:0][TAP_W-1:0] fecfg1_taps,
    output logic          [  NUM_BANKS-1:0][TAP_IDX_W-1:0]            fecfg1_ntaps_m1,
    // Code writes
    output logic                                                      codewr_write,
    output logic                                                      codewr_buffer,
    output logic          [CODE_ADDR_W-1:0]                           codewr_addr,
    output logic          [           31:0]                           codewr_data,
    output logic          [            3:0]                           codewr_strb,
    // Preload
    output logic                                                      preload_request,
    output pa_precfg_t                                                preload_cfg,
    input  logic                                                      preload_done,
    input  logic                                                      preload_swapped,
    // Pass records
    output logic                                                      pass_record_valid,
    output pa_passrec_t                                               pass_record,
    output pa_mfcfg_t     [            1:0]                           pass_context_cfg,
    input  logic                                                      pass_job_end,
    // Results
    input  logic                                                      results_head_valid,
    input  pa_report_t                                                results_head,
    input  logic          [            3:0]                           results_count,
    output logic                                                      results_pop,
    input  logic                                                      results_written,
    input  logic                                                      results_written_last,
    // Interrupt
    output logic                                                      irq
);
  pa_apb_if apb ();
  pa_sched_if sched0 ();
  pa_sched_if sched1 ();
  pa_fecfg_if fecfg0 ();
  pa_fecfg_if fecfg1 ();
  pa_codewr_if codewr ();
  pa_preload_if preload ();
  pa_pass_if pass ();
  pa_result_if results ();

  // ---- APB ----
  assign apb.psel             = apb_psel;
  assign apb.penable          = apb_penable;
  assign apb.pwrite           = apb_pwrite;
  assign apb.paddr            = apb_paddr;
  assign apb.pwdata           = apb_pwdata;
  assign apb.pstrb            = apb_pstrb;
  assign apb.pprot            = apb_pprot;
  assign apb_pready           = apb.pready;
  assign apb_prdata           = apb.prdata;
  assign apb_pslverr          = apb.pslverr;

  // ---- Schedules ----
  assign sched0.sel           = sched0_sel;
  assign sched0.sel_index     = sched0_sel_index;
  assign sched0.sel_blanked   = sched0_sel_blanked;
  assign sched0_tag_valid     = sched0.tag_valid;
  assign sched0_tag           = sched0.tag;
  assign sched0_retune        = sched0.retune;
  assign sched0_retune_words  = sched0.retune_words;
  assign sched0_start         = sched0.start;
  assign sched0_start_cfg     = sched0.start_cfg;

  assign sched1.sel           = sched1_sel;
  assign sched1.sel_index     = sched1_sel_index;
  assign sched1.sel_blanked   = sched1_sel_blanked;
  assign sched1_tag_valid     = sched1.tag_valid;
  assign sched1_tag           = sched1.tag;
  assign sched1_retune        = sched1.retune;
  assign sched1_retune_words  = sched1.retune_words;
  assign sched1_start         = sched1.start;
  assign sched1_start_cfg     = sched1.start_cfg;

  // ---- Front-end configuration ----
  assign fecfg0_blank_cfg     = fecfg0.blank_cfg;
  assign fecfg0.blank_count   = fecfg0_blank_count;
  assign fecfg0_taps          = fecfg0.taps;
  assign fecfg0_ntaps_m1      = fecfg0.ntaps_m1;

  assign fecfg1_blank_cfg     = fecfg1.blank_cfg;
  assign fecfg1.blank_count   = fecfg1_blank_count;
  assign fecfg1_taps          = fecfg1.taps;
  assign fecfg1_ntaps_m1      = fecfg1.ntaps_m1;

  // ---- Code writes and preload ----
  assign codewr_write         = codewr.write;
  assign codewr_buffer        = codewr.buffer;
  assign codewr_addr          = codewr.addr;
  assign codewr_data          = codewr.data;
  assign codewr_strb          = codewr.strb;

  assign preload_request      = preload.request;
  assign preload_cfg          = preload.cfg;
  assign preload.done         = preload_done;
  assign preload.swapped      = preload_swapped;

  // ---- Pass records and results ----
  assign pass_record_valid    = pass.record_valid;
  assign pass_record          = pass.record;
  assign pass_context_cfg     = pass.context_cfg;
  assign pass.job_end         = pass_job_end;

  assign results.head_valid   = results_head_valid;
  assign results.head         = results_head;
  assign results.count        = results_count;
  assign results_pop          = results.pop;
  assign results.written      = results_written;
  assign results.written_last = results_written_last;

  pa_ctrl #(
      .PORT1_EN     (PORT1_EN),
      .BOC_DIRECT_EN(BOC_DIRECT_EN),
      .BLANKING_EN  (BLANKING_EN)
  ) u_ctrl (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb.completer),
      .sched0 (sched0.sequencer),
      .sched1 (sched1.sequencer),
      .fecfg0 (fecfg0.control),
      .fecfg1 (fecfg1.control),
      .codewr (codewr.control),
      .preload(preload.control),
      .pass   (pass.control),
      .results(results.control),
      .irq    (irq)
  );
endmodule
