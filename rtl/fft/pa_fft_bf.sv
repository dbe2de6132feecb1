// ============================================================================
// pa_fft_bf.sv : delay-feedback butterfly of the radix-2² FFT
// ============================================================================

module pa_fft_bf #(
    parameter  int IN_W  = 8,
    parameter  int DELAY = 8,
    localparam int OUT_W = IN_W + 1
) (
    input  logic                    clk,
    input  logic                    second,
    input  logic                    rotate,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  logic signed [OUT_W-1:0] line_re[DELAY];
  logic signed [OUT_W-1:0] line_im[DELAY];
  logic signed [OUT_W-1:0] wide_re;
  logic signed [OUT_W-1:0] wide_im;
  logic signed [OUT_W-1:0] turned_re;
  logic signed [OUT_W-1:0] turned_im;
  logic signed [OUT_W-1:0] held_re;
  logic signed [OUT_W-1:0] held_im;

  assign wide_re = OUT_W'(in_re);
  assign wide_im = OUT_W'(in_im);
  assign held_re = line_re[DELAY-1];
  assign held_im = line_im[DELAY-1];

  // Multiply by -j
  always_comb begin
    if (second && rotate) begin
      turned_re = wide_im;
      turned_im = -wide_re;
    end else begin
      turned_re = wide_re;
      turned_im = wide_im;
    end
  end

  // First half fills the line, second half adds and stores the difference
  always_ff @(posedge clk) begin
    if (second) begin
      out_re     <= held_re + turned_re;
      out_im     <= held_im + turned_im;
      line_re[0] <= held_re - turned_re;
      line_im[0] <= held_im - turned_im;
    end else begin
      out_re     <= held_re;
      out_im     <= held_im;
      line_re[0] <= turned_re;
      line_im[0] <= turned_im;
    end
    for (int k = 1; k < DELAY; k++) begin
      line_re[k] <= line_re[k-1];
      line_im[k] <= line_im[k-1];
    end
  end

endmodule
