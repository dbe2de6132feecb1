// ============================================================================
// pa_fft_twiddle.sv : two-stage twiddle multiply of the FFT
// ============================================================================

module pa_fft_twiddle
  import pa_pkg::*;
#(
    parameter  int IN_W  = 10,
    localparam int OUT_W = IN_W + 1
) (
    input  logic                    clk,
    input  logic        [BIN_W-1:0] next_index,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  localparam int PRODUCT_W = IN_W + TWIDDLE_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int FRACTION = 12;

  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1 << (FRACTION - 1));

  logic signed [TWIDDLE_W-1:0] next_cosine;
  logic signed [TWIDDLE_W-1:0] next_sine;
  logic signed [TWIDDLE_W-1:0] cosine;
  logic signed [TWIDDLE_W-1:0] sine;
  logic signed [TWIDDLE_W-1:0] sine_negated;
  logic signed [PRODUCT_W-1:0] product_ac;
  logic signed [PRODUCT_W-1:0] product_bs;
  logic signed [PRODUCT_W-1:0] product_bc;
  logic signed [PRODUCT_W-1:0] product_as_negated;
  logic signed [    SUM_W-1:0] sum_re;
  logic signed [    SUM_W-1:0] sum_im;

  // ---- Coefficients ----
  // The index is the position in the stream, 8 k1 + 4 k2 + n3, and selects
  // W^(n3 (k1 + 2 k2)) as 4096 cos and 4096 sin. The pair is looked up from
  // the next point's index and registered, so that the multipliers start
  // from flops and the position's fan-out stays off the products. The sine
  // is also held negated for the a s product, so that each sine register
  // feeds one multiplier.
  always_comb begin
    case (next_index)
      4'd5, 4'd10:  {next_cosine, next_sine} = {14'sd2896, 14'sd2896};
      4'd6:         {next_cosine, next_sine} = {14'sd0, 14'sd4096};
      4'd7, 4'd14:  {next_cosine, next_sine} = {-14'sd2896, 14'sd2896};
      4'd9:         {next_cosine, next_sine} = {14'sd3784, 14'sd1567};
      4'd11, 4'd13: {next_cosine, next_sine} = {14'sd1567, 14'sd3784};
      4'd15:        {next_cosine, next_sine} = {-14'sd3784, -14'sd1567};
      default:      {next_cosine, next_sine} = {14'sd4096, 14'sd0};
    endcase
  end

  always_ff @(posedge clk) begin
    cosine       <= next_cosine;
    sine         <= next_sine;
    sine_negated <= -next_sine;
  end

  // ---- Products ----
  always_ff @(posedge clk) begin
    product_ac         <= PRODUCT_W'(in_re) * PRODUCT_W'(cosine);
    product_bs         <= PRODUCT_W'(in_im) * PRODUCT_W'(sine);
    product_bc         <= PRODUCT_W'(in_im) * PRODUCT_W'(cosine);
    product_as_negated <= PRODUCT_W'(in_re) * PRODUCT_W'(sine_negated);
  end

  // ---- Round ----
  assign sum_re = SUM_W'(product_ac) + SUM_W'(product_bs) + HALF;
  assign sum_im = SUM_W'(product_bc) + SUM_W'(product_as_negated) + HALF;

  always_ff @(posedge clk) begin
    out_re <= OUT_W'(sum_re >>> FRACTION);
    out_im <= OUT_W'(sum_im >>> FRACTION);
  end

endmodule
