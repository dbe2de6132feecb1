// ============================================================================
// pa_code_window.sv : 1,024-bit replica window with fold slices
// ============================================================================

module pa_code_window
  import pa_pkg::*;
(
    input  logic                 clk,
    input  logic                 shift,
    input  logic                 bit_in,
    input  logic [   FOLD_W-1:0] fold,
    output logic [NUM_LANES-1:0] slice
);

  logic [NUM_HYP-1:0] bits_q;

  // Hypothesis h sits at bit h, and new replica bits enter at the top.
  always_ff @(posedge clk) begin
    if (shift) begin
      bits_q <= {bit_in, bits_q[NUM_HYP-1:1]};
    end
  end

  assign slice = bits_q[fold*NUM_LANES+:NUM_LANES];

endmodule
