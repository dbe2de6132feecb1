// ============================================================================
// pa_index_counter.sv : input sample index counted in two halves
// ============================================================================

module pa_index_counter #(
    parameter int WIDTH = 48,
    parameter int LOW_W = WIDTH / 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    output logic [WIDTH-1:0] count
);

  localparam logic [LOW_W-1:0] LOW_NEAR_FULL = ~LOW_W'(1);

  // Whether the low half is all ones is registered a step ahead, so that no
  // carry chain is longer than a half.
  logic low_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      low_full <= 1'b0;
    end else if (enable) begin
      count[LOW_W-1:0] <= count[LOW_W-1:0] + 1'b1;
      if (low_full) begin
        count[WIDTH-1:LOW_W] <= count[WIDTH-1:LOW_W] + 1'b1;
      end
      low_full <= (count[LOW_W-1:0] == LOW_NEAR_FULL);
    end
  end

endmodule
