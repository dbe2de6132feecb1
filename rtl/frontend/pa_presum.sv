// ============================================================================
// pa_presum.sv : sums of 1, 2, 4 or 8 wiped samples
// ============================================================================

module pa_presum
  import pa_pkg::*;
#(
    parameter int SLOT_W = 6
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic signed [  WIPE_W-1:0] in_i,
    input  logic signed [  WIPE_W-1:0] in_q,
    input  logic                       in_first,
    input  logic                       in_last,
    input  logic        [  SLOT_W-1:0] in_slot,
    output logic                       sum_valid,
    output logic signed [PRESUM_W-1:0] sum_i,
    output logic signed [PRESUM_W-1:0] sum_q,
    output logic        [  SLOT_W-1:0] sum_slot
);

  // --------------------------------------------------------------------------
  // Group sums
  // --------------------------------------------------------------------------
  // Eight samples of at most 127 need 11 bits, so the sum never wraps.
  logic signed [PRESUM_W-1:0] base_i;
  logic signed [PRESUM_W-1:0] base_q;

  assign base_i = in_first ? PRESUM_W'(0) : sum_i;
  assign base_q = in_first ? PRESUM_W'(0) : sum_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum_i    <= base_i + PRESUM_W'(in_i);
      sum_q    <= base_q + PRESUM_W'(in_q);
      sum_slot <= in_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= in_valid && in_last;
    end
  end

endmodule
