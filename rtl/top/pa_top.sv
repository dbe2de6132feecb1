// ============================================================================
// pa_top.sv : Pasilla-ACQ acquisition engine top level
// ============================================================================

module pa_top
  import pa_pkg::*;
#(
    parameter bit PORT1_EN      = 1'b1,
    parameter bit BOC_DIRECT_EN = 1'b1,
    parameter bit BLANKING_EN   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ADC port 0
    input logic                       adc0_valid,
    input logic signed [SAMPLE_W-1:0] adc0_i,
    input logic signed [SAMPLE_W-1:0] adc0_q,

    // ADC port 1
    input logic                       adc1_valid,
    input logic signed [SAMPLE_W-1:0] adc1_i,
    input logic signed [SAMPLE_W-1:0] adc1_q,

    // APB4 completer
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [ADDR_W-1:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic              pready,
    output logic [      31:0] prdata,
    output logic              pslverr,

    // Interrupt
    output logic irq
);

  // --------------------------------------------------------------------------
  // Unit interfaces
  // --------------------------------------------------------------------------
  pa_apb_if apb ();
  pa_sched_if sched0 ();
  pa_sched_if sched1 ();
  pa_fecfg_if fecfg0 ();
  pa_fecfg_if fecfg1 ();
  pa_sample_if samples0 ();
  pa_sample_if samples1 ();
  pa_codewr_if codewr ();
  pa_preload_if preload ();
  pa_window_if window ();
  pa_pass_if pass ();
  pa_dump_if dump ();
  pa_bin_if spectrum ();
  pa_cell_if cells ();
  pa_result_if results ();

  // --------------------------------------------------------------------------
  // APB pins
  // --------------------------------------------------------------------------
  assign apb.psel    = psel;
  assign apb.penable = penable;
  assign apb.pwrite  = pwrite;
  assign apb.paddr   = paddr;
  assign apb.pwdata  = pwdata;
  assign apb.pstrb   = pstrb;
  assign apb.pprot   = pprot;
  assign pready      = apb.pready;
  assign prdata      = apb.prdata;
  assign pslverr     = apb.pslverr;

  // --------------------------------------------------------------------------
  // Front ends
  // --------------------------------------------------------------------------
  pa_frontend #(
      .BLANKING_EN(BLANKING_EN)
  ) u_frontend0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(adc0_valid),
      .adc_i    (adc0_i),
      .adc_q    (adc0_q),
      .sched    (sched0.frontend),
      .cfg      (fecfg0.frontend),
      .samples  (samples0.source)
  );

  if (PORT1_EN) begin : g_port1
    pa_frontend #(
        .BLANKING_EN(BLANKING_EN)
    ) u_frontend1 (
        .clk      (clk),
        .rst_n    (rst_n),
        .adc_valid(adc1_valid),
        .adc_i    (adc1_i),
        .adc_q    (adc1_q),
        .sched    (sched1.frontend),
        .cfg      (fecfg1.frontend),
        .samples  (samples1.source)
    );
  end else begin : g_no_port1
    assign sched1.sel         = 1'b0;
    assign sched1.sel_index   = '0;
    assign sched1.sel_blanked = '0;
    assign fecfg1.blank_count = '0;
    assign samples1.valid     = 1'b0;
    assign samples1.sample    = '0;
  end

  // --------------------------------------------------------------------------
  // Replica
  // --------------------------------------------------------------------------
  pa_code #(
      .BOC_DIRECT_EN(BOC_DIRECT_EN)
  ) u_code (
      .clk    (clk),
      .rst_n  (rst_n),
      .writes (codewr.code),
      .preload(preload.code),
      .window (window.code)
  );

  // --------------------------------------------------------------------------
  // Matched filter
  // --------------------------------------------------------------------------
  pa_mf u_mf (
      .clk     (clk),
      .rst_n   (rst_n),
      .samples0(samples0.sink),
      .samples1(samples1.sink),
      .pass    (pass.filter),
      .window  (window.filter),
      .dump    (dump.filter)
  );

  // --------------------------------------------------------------------------
  // FFT, accumulation and peaks
  // --------------------------------------------------------------------------
  pa_fft u_fft (
      .clk     (clk),
      .rst_n   (rst_n),
      .dump    (dump.fft),
      .spectrum(spectrum.fft)
  );

  pa_nc u_nc (
      .clk  (clk),
      .rst_n(rst_n),
      .spectrum(spectrum.nc),
      .cells   (cells.nc)
  );

  pa_peak u_peak (
      .clk    (clk),
      .rst_n  (rst_n),
      .cells  (cells.peak),
      .results(results.peak)
  );

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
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
