// ============================================================================
// pa_mit.sv : mitigation front end top level
// ============================================================================

module pa_mit
  import pa_mit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC ports
    input logic                    adc_valid,
    input logic signed [ADC_W-1:0] adc0_i,
    input logic signed [ADC_W-1:0] adc0_q,
    input logic signed [ADC_W-1:0] adc1_i,
    input logic signed [ADC_W-1:0] adc1_q,

    // Sample outputs
    output logic                    out_valid,
    output logic signed [OUT_W-1:0] out0_i,
    output logic signed [OUT_W-1:0] out0_q,
    output logic signed [OUT_W-1:0] out1_i,
    output logic signed [OUT_W-1:0] out1_q,
    output logic                    out0_blank,
    output logic                    out1_blank,

    // APB4 completer
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [pa_pkg::ADDR_W-1:0] paddr,
    input  logic [              31:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [              31:0] prdata,
    output logic                      pslverr,

    output logic irq
);

  localparam int LINKS = NUM_STAGES + 1;

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------
  pa_apb_if apb ();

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
  // Control
  // --------------------------------------------------------------------------
  pa_mit_stream_if #(.WIDTH(ADC_W)) adc_stream[NUM_PORTS] ();
  pa_mit_blank_if blank_ctrl[NUM_PORTS] ();
  pa_mit_notch_if notch_ctrl[NUM_PORTS*NUM_STAGES] ();
  pa_mit_requant_if requant_ctrl[NUM_PORTS] ();

  logic [NUM_PORTS-1:0]            output_clear;
  logic [NUM_PORTS-1:0][ADC_W-1:0] adc_i;
  logic [NUM_PORTS-1:0][ADC_W-1:0] adc_q;

  assign adc_i = {adc1_i, adc0_i};
  assign adc_q = {adc1_q, adc0_q};

  pa_mit_ctrl u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb         (apb),
      .adc_valid   (adc_valid),
      .adc_i       (adc_i),
      .adc_q       (adc_q),
      .adc_stream  (adc_stream),
      .blank       (blank_ctrl),
      .notch       (notch_ctrl),
      .requant     (requant_ctrl),
      .output_clear(output_clear),
      .irq         (irq)
  );

  // --------------------------------------------------------------------------
  // Chains
  // --------------------------------------------------------------------------
  // link[p * LINKS] leaves the blanker of port p, and link[p * LINKS + j + 1]
  // leaves its notch stage j.
  pa_mit_stream_if #(.WIDTH(STREAM_W)) link[NUM_PORTS*LINKS] ();
  pa_mit_stream_if #(.WIDTH(OUT_W)) out_stream[NUM_PORTS] ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_chain
    pa_mit_blank u_blank (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_stream (adc_stream[p]),
        .out_stream(link[p*LINKS]),
        .unit      (blank_ctrl[p])
    );

    for (genvar j = 0; j < NUM_STAGES; j++) begin : g_stage
      pa_mit_notch u_notch (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_stream (link[p*LINKS+j]),
          .out_stream(link[p*LINKS+j+1]),
          .unit      (notch_ctrl[p*NUM_STAGES+j])
      );
    end

    pa_mit_requant u_requant (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_stream (link[p*LINKS+NUM_STAGES]),
        .out_stream(out_stream[p]),
        .unit      (requant_ctrl[p])
    );
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  // Outputs are zero in every cycle without a strobe. An empty sample leaves
  // with its blank flag set. After an immediate apply the requantizer's
  // output register empties its samples from the cycle after the load, so
  // the two samples that it holds before then are cleared here.
  localparam logic signed [OUT_W-1:0] QUIET = '0;

  logic                        valid_q;
  logic signed [    OUT_W-1:0] i_q     [NUM_PORTS];
  logic signed [    OUT_W-1:0] q_q     [NUM_PORTS];
  logic        [NUM_PORTS-1:0] blank_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_output
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        i_q[p]     <= '0;
        q_q[p]     <= '0;
        blank_q[p] <= 1'b0;
      end else begin
        blank_q[p] <= out_stream[p].valid &&
            (out_stream[p].blank || out_stream[p].empty || output_clear[p]);
        if (out_stream[p].valid && !output_clear[p]) begin
          i_q[p] <= out_stream[p].i;
          q_q[p] <= out_stream[p].q;
        end else begin
          i_q[p] <= '0;
          q_q[p] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= out_stream[0].valid;
    end
  end

  // The pins are gated with the reset, so they are quiet from the first reset
  // cycle, before the registers have taken their reset values.
  assign out_valid  = valid_q && rst_n;
  assign out0_i     = rst_n ? i_q[0] : QUIET;
  assign out0_q     = rst_n ? q_q[0] : QUIET;
  assign out1_i     = rst_n ? i_q[1] : QUIET;
  assign out1_q     = rst_n ? q_q[1] : QUIET;
  assign out0_blank = blank_q[0] && rst_n;
  assign out1_blank = blank_q[1] && rst_n;

endmodule
