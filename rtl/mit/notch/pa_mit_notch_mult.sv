// ============================================================================
// pa_mit_notch_mult.sv : registered signed multiply-add of a notch stage
// ============================================================================

module pa_mit_notch_mult #(
    parameter int A_W = 17,
    parameter int B_W = 13
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    input  logic signed [A_W+B_W-1:0] addend,
    output logic signed [A_W+B_W-1:0] product
);

  always_ff @(posedge clk) begin
    product <= (A_W + B_W)'(a) * (A_W + B_W)'(b) + addend;
  end

endmodule
