// ============================================================================
// pa_index_counter_sva.sv : split index counter against a plain counter
// ============================================================================

module pa_index_counter_sva #(
    parameter int WIDTH = 48,
    parameter int LOW_W = WIDTH / 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic [WIDTH-1:0] count,
    input logic             low_full
);

  // --------------------------------------------------------------------------
  // Reference counter
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] model_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else if (enable) begin
      model_count <= model_count + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties proved by formal/pa_index_counter.sby
  // --------------------------------------------------------------------------
  a_plain_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count)
  else $error("index %0d, plain counter %0d", count, model_count);

  a_low_full :
  assert property (@(posedge clk) disable iff (!rst_n) low_full == (count[LOW_W-1:0] == '1))
  else $error("carry flag %0b with low half %h", low_full, count[LOW_W-1:0]);

endmodule

bind pa_index_counter pa_index_counter_sva #(
    .WIDTH(WIDTH),
    .LOW_W(LOW_W)
) u_index_counter_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .enable  (enable),
    .count   (count),
    .low_full(low_full)
);
