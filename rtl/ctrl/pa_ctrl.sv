// ============================================================================
// pa_ctrl.sv : register file, job queue and sweep sequencer
// ============================================================================

module pa_ctrl #(
    parameter bit PORT1_EN      = 1'b1,
    parameter bit BOC_DIRECT_EN = 1'b1,
    parameter bit BLANKING_EN   = 1'b1
) (
    input  logic                 clk,
    input  logic                 rst_n,
           pa_apb_if.completer   apb,
           pa_sched_if.sequencer sched0,
           pa_sched_if.sequencer sched1,
           pa_fecfg_if.control   fecfg0,
           pa_fecfg_if.control   fecfg1,
           pa_codewr_if.control  codewr,
           pa_preload_if.control preload,
           pa_pass_if.control    pass,
           pa_result_if.control  results,
    output logic                 irq
);

  pa_job_if jobs ();

  pa_ctrl_regs #(
      .PORT1_EN     (PORT1_EN),
      .BOC_DIRECT_EN(BOC_DIRECT_EN),
      .BLANKING_EN  (BLANKING_EN)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb    (apb),
      .fecfg0 (fecfg0),
      .fecfg1 (fecfg1),
      .codewr (codewr),
      .jobs   (jobs.registers),
      .results(results),
      .irq    (irq)
  );

  pa_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched0 (sched0),
      .sched1 (sched1),
      .preload(preload),
      .pass   (pass),
      .jobs   (jobs.sequencer)
  );

endmodule
