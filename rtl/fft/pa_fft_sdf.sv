// ============================================================================
// pa_fft_sdf.sv : radix-2² single-path delay-feedback 16-point FFT
// ============================================================================

// Frames of 16 points enter in natural order, one point a cycle, with the
// position counting 0 to 15 and never stalling. Results leave 21 cycles
// later in bit-reversed order. A frame depends on its own points only, so
// idle frames may carry anything.
module pa_fft_sdf
  import pa_pkg::*;
(
    input  logic                     clk,
    input  logic        [ BIN_W-1:0] in_position,
    input  logic signed [DUMP_W-1:0] in_re,
    input  logic signed [DUMP_W-1:0] in_im,
    output logic signed [ FFT_W-1:0] out_re,
    output logic signed [ FFT_W-1:0] out_im
);

  localparam int A_W = DUMP_W + 1;
  localparam int B_W = A_W + 1;
  localparam int T_W = B_W + 1;
  localparam int C_W = T_W + 1;

  // Stream position at each stage input, from the latencies of the stages
  // before it (butterfly DELAY + 1, twiddle 2). The twiddle takes the
  // position of its next point, one less behind.
  localparam logic [BIN_W-1:0] B_OFFSET = 4'd9;
  localparam logic [BIN_W-1:0] T_OFFSET = 4'd13;
  localparam logic [BIN_W-1:0] D_OFFSET = 4'd3;

  logic                    second_b;
  logic                    rotate_b;
  logic        [BIN_W-1:0] next_position_t;
  logic                    second_d;
  logic                    rotate_d;
  logic signed [  A_W-1:0] a_re;
  logic signed [  A_W-1:0] a_im;
  logic signed [  B_W-1:0] b_re;
  logic signed [  B_W-1:0] b_im;
  logic signed [  T_W-1:0] t_re;
  logic signed [  T_W-1:0] t_im;
  logic signed [  C_W-1:0] c_re;
  logic signed [  C_W-1:0] c_im;

  assign {rotate_b, second_b} = 2'((in_position - B_OFFSET) >> 2);
  assign next_position_t      = in_position - T_OFFSET;
  assign {rotate_d, second_d} = 2'(in_position - D_OFFSET);

  // ---- Stage A, n1 ----
  pa_fft_bf #(
      .IN_W (DUMP_W),
      .DELAY(8)
  ) u_stage_a (
      .clk   (clk),
      .second(in_position[3]),
      .rotate(1'b0),
      .in_re (in_re),
      .in_im (in_im),
      .out_re(a_re),
      .out_im(a_im)
  );

  // ---- Stage B, n2 with -j for k1 = 1 ----
  pa_fft_bf #(
      .IN_W (A_W),
      .DELAY(4)
  ) u_stage_b (
      .clk   (clk),
      .second(second_b),
      .rotate(rotate_b),
      .in_re (a_re),
      .in_im (a_im),
      .out_re(b_re),
      .out_im(b_im)
  );

  // ---- Twiddle ----
  pa_fft_twiddle #(
      .IN_W(B_W)
  ) u_twiddle (
      .clk       (clk),
      .next_index(next_position_t),
      .in_re     (b_re),
      .in_im     (b_im),
      .out_re    (t_re),
      .out_im    (t_im)
  );

  // ---- Stage C, n3a ----
  // Its input position equals the core input position, 16 cycles later.
  pa_fft_bf #(
      .IN_W (T_W),
      .DELAY(2)
  ) u_stage_c (
      .clk   (clk),
      .second(in_position[1]),
      .rotate(1'b0),
      .in_re (t_re),
      .in_im (t_im),
      .out_re(c_re),
      .out_im(c_im)
  );

  // ---- Stage D, n3b with -j for k3a = 1 ----
  pa_fft_bf #(
      .IN_W (C_W),
      .DELAY(1)
  ) u_stage_d (
      .clk   (clk),
      .second(second_d),
      .rotate(rotate_d),
      .in_re (c_re),
      .in_im (c_im),
      .out_re(out_re),
      .out_im(out_im)
  );

endmodule
