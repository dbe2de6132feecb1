// ============================================================================
// pa_index_counter_formal.sv : split index counter equals a plain counter
// ============================================================================

module pa_index_counter_formal
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable
);

  localparam int WIDTH = INDEX_W;
  localparam int LOW_W = INDEX_W / 2;

  logic [WIDTH-1:0] count;

  pa_index_counter #(
      .WIDTH(WIDTH),
      .LOW_W(LOW_W)
  ) u_counter (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .count (count)
  );

  // ---- Reset in the first cycle ----
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // ---- Reference counter ----
  logic [WIDTH-1:0] model_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else if (enable) begin
      model_count <= model_count + 1'b1;
    end
  end

  // ---- Proved properties ----
  always_comb begin
    if (rst_n) assert (count == model_count);
  end

  // ---- Induction helper ----
  // The registered flag must match the low half, or induction starts from a
  // flag that carries early or late.
  always_comb begin
    if (rst_n) assert (u_counter.low_full == (count[LOW_W-1:0] == '1));
  end

endmodule
