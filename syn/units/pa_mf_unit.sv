// ============================================================================
// pa_mf_unit.sv : flat-port wrapper of pa_mf for layout
// ============================================================================
module pa_mf_unit
  import pa_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Samples of both ports
    input  logic                                         samples0_valid,
    input  pa_sample_t                                   samples0_sample,
    input  logic                                         samples1_valid,
    input  pa_sample_t                                   samples1_sample,
    // Pass records
    input  logic                                         pass_record_valid,
    input  pa_passrec_t                                  pass_record,
    input  pa_mfcfg_t   [            1:0]                pass_context_cfg,
    output logic                                         pass_job_end,
    // Window
    output logic                                         window_read,
    output logic        [FOLD_COPIES-1:0][NUM_FOLDS-1:0] window_fold_select,
    input  logic        [  NUM_LANES-1:0]                window_slice,
    output logic                                         window_advance,
    output logic                                         window_swap,
    // Dump
    output logic                                         dump_row_valid,
    output logic        [     PART_W-1:0]                dump_row_part,
    output logic        [     FOLD_W-1:0]                dump_row_fold,
    output logic        [ DUMP_ROW_W-1:0]                dump_row_data,
    output logic                                         dump_desc_valid,
    output pa_desc_t                                     dump_desc
);
  pa_sample_if samples0 ();
  pa_sample_if samples1 ();
  pa_pass_if pass ();
  pa_window_if window ();
  pa_dump_if dump ();

  assign samples0.valid     = samples0_valid;
  assign samples0.sample    = samples0_sample;
  assign samples1.valid     = samples1_valid;
  assign samples1.sample    = samples1_sample;

  assign pass.record_valid  = pass_record_valid;
  assign pass.record        = pass_record;
  assign pass.context_cfg   = pass_context_cfg;
  assign pass_job_end       = pass.job_end;

  assign window_read        = window.read;
  assign window_fold_select = window.fold_select;
  assign window.slice       = window_slice;
  assign window_advance     = window.advance;
  assign window_swap        = window.swap;

  assign dump_row_valid     = dump.row_valid;
  assign dump_row_part      = dump.row_part;
  assign dump_row_fold      = dump.row_fold;
  assign dump_row_data      = dump.row_data;
  assign dump_desc_valid    = dump.desc_valid;
  assign dump_desc          = dump.desc;

  pa_mf u_mf (
      .clk     (clk),
      .rst_n   (rst_n),
      .samples0(samples0.sink),
      .samples1(samples1.sink),
      .pass    (pass.filter),
      .window  (window.filter),
      .dump    (dump.filter)
  );
endmodule
