// ============================================================================
// pa_mit_notch_removed.sv : power removed by a notch stage over a window
// ============================================================================

module pa_mit_notch_removed
  import pa_mit_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic signed [ STREAM_W-1:0] x_re,
    input  logic signed [ STREAM_W-1:0] x_im,
    input  logic signed [ STREAM_W-1:0] y_re,
    input  logic signed [ STREAM_W-1:0] y_im,
    input  logic                        take_re,
    input  logic                        take_im,
    input  logic                        counted,
    input  logic                        copy,
    output logic signed [REMOVED_W-1:0] snapshot
);

  localparam int WIDE_W = STREAM_W + 2;
  localparam int PART_W = WIDE_W - STREAM_FRAC;
  localparam int PRODUCT_W = 2 * PART_W;
  localparam int SUM_W = REMOVED_W + 1;

  localparam logic signed [WIDE_W-1:0] HALF_LSB = WIDE_W'(1) <<< (STREAM_FRAC - 1);
  localparam logic signed [SUM_W-1:0] REMOVED_MAX = (SUM_W'(1) <<< (REMOVED_W - 1)) - 1;

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  // X - Y and X + Y are rounded to whole ADC steps and registered, the real
  // parts in u + 3 and the imaginary parts in u + 4, so that one small
  // multiplier forms both products. The multiplier adds its own last product
  // except in u + 4, so it holds the real product from u + 5, the sum of both
  // from u + 6 and, with zero operands, keeps that sum until the next sample.
  // Each part of D and S is within 4,096, so the sum fits the product.
  logic signed [   PART_W-1:0] difference;
  logic signed [   PART_W-1:0] total;
  logic signed [PRODUCT_W-1:0] addend;
  logic signed [PRODUCT_W-1:0] product;

  function automatic logic signed [PART_W-1:0] whole_steps(input logic signed [WIDE_W-1:0] value);
    return PART_W'((value + HALF_LSB) >>> STREAM_FRAC);
  endfunction

  always_ff @(posedge clk) begin
    if (take_re) begin
      difference <= whole_steps(WIDE_W'(x_re) - WIDE_W'(y_re));
      total      <= whole_steps(WIDE_W'(x_re) + WIDE_W'(y_re));
    end else if (take_im) begin
      difference <= whole_steps(WIDE_W'(x_im) - WIDE_W'(y_im));
      total      <= whole_steps(WIDE_W'(x_im) + WIDE_W'(y_im));
    end else begin
      difference <= '0;
      total      <= '0;
    end
  end

  assign addend = take_im ? PRODUCT_W'(0) : product;

  pa_mit_notch_mult #(
      .A_W(PART_W),
      .B_W(PART_W)
  ) u_multiplier (
      .clk    (clk),
      .a      (difference),
      .b      (total),
      .addend (addend),
      .product(product)
  );

  // --------------------------------------------------------------------------
  // Window sum
  // --------------------------------------------------------------------------
  logic signed [    SUM_W-1:0] sum_wide;
  logic signed [REMOVED_W-1:0] sum_next;
  logic signed [REMOVED_W-1:0] sum;

  always_comb begin
    sum_wide = SUM_W'(sum) + SUM_W'(product);
    if (!counted) begin
      sum_next = sum;
    end else if (sum_wide > REMOVED_MAX) begin
      sum_next = REMOVED_W'(REMOVED_MAX);
    end else if (sum_wide < -REMOVED_MAX) begin
      sum_next = -REMOVED_W'(REMOVED_MAX);
    end else begin
      sum_next = REMOVED_W'(sum_wide);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum      <= '0;
      snapshot <= '0;
    end else if (copy) begin
      sum      <= '0;
      snapshot <= sum_next;
    end else begin
      sum <= sum_next;
    end
  end

endmodule
