// ============================================================================
// pa_code_window.sv : 1,024-bit replica window with fold slices
// ============================================================================

module pa_code_window
  import pa_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  shift,
    input  logic                                  bit_in,
    input  logic [FOLD_COPIES-1:0][NUM_FOLDS-1:0] fold_select,
    output logic [  NUM_LANES-1:0]                slice
);

  localparam int COPY_LANES = NUM_LANES / FOLD_COPIES;

  logic [NUM_HYP-1:0] bits_q;

  // Hypothesis h sits at bit h, and new replica bits enter at the top.
  always_ff @(posedge clk) begin
    if (shift) begin
      bits_q <= {bit_in, bits_q[NUM_HYP-1:1]};
    end
  end

  // One-hot fold select, an AND-OR of the 16 folds of each lane
  always_comb begin
    slice = '0;
    for (int f = 0; f < NUM_FOLDS; f++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        slice[lane] = slice[lane] | (fold_select[lane/COPY_LANES][f] & bits_q[f*NUM_LANES+lane]);
      end
    end
  end

endmodule
