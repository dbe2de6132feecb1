// ============================================================================
// pa_wipeoff.sv : carrier rotation of one blanked input sample
// ============================================================================

module pa_wipeoff
  import pa_pkg::*;
#(
    parameter int SLOT_W = 6
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic signed [SAMPLE_W-1:0] in_i,
    input  logic signed [SAMPLE_W-1:0] in_q,
    input  logic                       in_first,
    input  logic                       in_last,
    input  logic        [  SLOT_W-1:0] in_slot,
    input  logic signed [  WIPE_W-1:0] cosine,
    input  logic signed [  WIPE_W-1:0] sine,
    output logic                       out_valid,
    output logic signed [  WIPE_W-1:0] out_i,
    output logic signed [  WIPE_W-1:0] out_q,
    output logic                       out_first,
    output logic                       out_last,
    output logic        [  SLOT_W-1:0] out_slot
);

  localparam int PRODUCT_W = SAMPLE_W + WIPE_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFT = 4;

  // --------------------------------------------------------------------------
  // Rotation
  // --------------------------------------------------------------------------
  // |I c + Q s| stays below 8 * 127 * sqrt(2), so the rounded result fits
  // the 8-bit wiped sample without saturation.
  logic signed [PRODUCT_W-1:0] i_cos;
  logic signed [PRODUCT_W-1:0] q_sin;
  logic signed [PRODUCT_W-1:0] q_cos;
  logic signed [PRODUCT_W-1:0] i_sin;
  logic signed [    SUM_W-1:0] sum_i;
  logic signed [    SUM_W-1:0] sum_q;
  logic signed [   WIPE_W-1:0] round_i;
  logic signed [   WIPE_W-1:0] round_q;

  assign i_cos   = PRODUCT_W'(in_i) * PRODUCT_W'(cosine);
  assign q_sin   = PRODUCT_W'(in_q) * PRODUCT_W'(sine);
  assign q_cos   = PRODUCT_W'(in_q) * PRODUCT_W'(cosine);
  assign i_sin   = PRODUCT_W'(in_i) * PRODUCT_W'(sine);
  assign sum_i   = SUM_W'(i_cos) + SUM_W'(q_sin);
  assign sum_q   = SUM_W'(q_cos) - SUM_W'(i_sin);
  assign round_i = WIPE_W'((sum_i + SUM_W'(1 << (SHIFT - 1))) >>> SHIFT);
  assign round_q = WIPE_W'((sum_q + SUM_W'(1 << (SHIFT - 1))) >>> SHIFT);

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_i     <= round_i;
      out_q     <= round_q;
      out_first <= in_first;
      out_last  <= in_last;
      out_slot  <= in_slot;
    end
  end

endmodule
