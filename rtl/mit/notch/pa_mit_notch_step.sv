// ============================================================================
// pa_mit_notch_step.sv : level of f, normalization and step of z
// ============================================================================

module pa_mit_notch_step
  import pa_mit_pkg::*;
#(
    parameter int PRODUCT_W = 30
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        load,
    input  logic signed [      F_W-1:0] f_re,
    input  logic signed [      F_W-1:0] f_im,
    input  logic                        level_rescale,
    input  logic                        level_clear,
    input  logic signed [     POLE_W:0] level_shift,
    input  logic                        level_update,
    input  logic                        exponent_update,
    input  logic                        norm_update,
    input  logic        [   STEP_W-1:0] step_shift,
    input  logic signed [PRODUCT_W-1:0] gradient_rr,
    input  logic signed [PRODUCT_W-1:0] gradient_ii,
    input  logic signed [PRODUCT_W-1:0] gradient_ir,
    input  logic signed [PRODUCT_W-1:0] gradient_ri,
    input  logic                        step_write,
    input  logic                        step_adapt,
    output logic signed [PRODUCT_W-1:0] rounding,
    output logic signed [   NORM_W-1:0] norm_re,
    output logic signed [   NORM_W-1:0] norm_im,
    output logic signed [  Z_ACC_W-1:0] step_re,
    output logic signed [  Z_ACC_W-1:0] step_im
);

  localparam int MAX_RESCALE = MAX_POLE - MIN_POLE;
  localparam int LEAD_W = LEVEL_W - LEVEL_SHIFT;
  localparam int EXPONENT_W = $clog2(LEAD_W);
  localparam int NORM_LEFT = NORM_FRAC - MIN_EXPONENT;
  localparam int NORM_SHIFTED_W = F_W + NORM_LEFT;
  localparam int STEP_LEFT = Z_ACC_FRAC - NORM_FRAC - MIN_EXPONENT;
  localparam int STEP_SHIFTED_W = PRODUCT_W + STEP_LEFT;
  localparam int STEP_SHIFT_W = $clog2(STEP_LEFT + (1 << STEP_W) + LEAD_W);
  localparam int NORM_MAX = (1 << (NORM_W - 1)) - 1;
  localparam int STEP_MAX = (1 << (Z_ACC_W - 1)) - 1;

  localparam logic [EXPONENT_W-1:0] EXPONENT_FLOOR = EXPONENT_W'(MIN_EXPONENT);

  // --------------------------------------------------------------------------
  // Level
  // --------------------------------------------------------------------------
  // Shifts in both directions are made as one right shift of a value moved
  // left by the largest left shift.
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] level_scaled;
  logic [LEVEL_W-1:0] envelope;

  logic [ POLE_W+1:0] level_right;

  assign level_right = $unsigned((POLE_W + 2)'(MAX_RESCALE) - (POLE_W + 2)'(level_shift));
  assign level_scaled = LEVEL_W'(({level, MAX_RESCALE'(0)}) >> level_right);
  assign envelope = LEVEL_W'($unsigned(
      f_re[F_W-1] ? -f_re : f_re
  )) + LEVEL_W'($unsigned(
      f_im[F_W-1] ? -f_im : f_im
  ));

  always_ff @(posedge clk) begin
    if (!rst_n || load || level_clear) begin
      level <= '0;
    end else if (level_rescale) begin
      level <= level_scaled;
    end else if (level_update) begin
      level <= level - (level >> LEVEL_SHIFT) + envelope;
    end
  end

  // --------------------------------------------------------------------------
  // Exponent
  // --------------------------------------------------------------------------
  logic [EXPONENT_W-1:0] exponent;
  logic [EXPONENT_W-1:0] lead;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < LEAD_W; bit_index++) begin
      if (level[LEVEL_SHIFT+bit_index]) begin
        lead = EXPONENT_W'(unsigned'(bit_index));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      exponent <= EXPONENT_FLOOR;
    end else if (exponent_update) begin
      exponent <= lead > EXPONENT_FLOOR ? lead : EXPONENT_FLOOR;
    end
  end

  // --------------------------------------------------------------------------
  // Normalized f and step shift
  // --------------------------------------------------------------------------
  // The gradient of a sample reads the normalized f of the previous one, so
  // the step shift is taken from the exponent stored with it before both
  // change.
  logic [  EXPONENT_W-1:0] norm_exponent;
  logic [STEP_SHIFT_W-1:0] step_right;

  function automatic logic signed [NORM_W-1:0] normalize(input logic signed [F_W-1:0] value,
                                                         input logic [EXPONENT_W-1:0] exponent_in);
    logic signed [NORM_SHIFTED_W-1:0] shifted;
    shifted = (NORM_SHIFTED_W'(value) <<< NORM_LEFT) >>> (exponent_in - EXPONENT_FLOOR);
    if (shifted > NORM_SHIFTED_W'(NORM_MAX)) begin
      return NORM_W'(NORM_MAX);
    end
    if (shifted < -NORM_SHIFTED_W'(NORM_MAX)) begin
      return -NORM_W'(NORM_MAX);
    end
    return NORM_W'(shifted);
  endfunction

  logic [STEP_SHIFT_W-1:0] step_right_next;

  assign step_right_next = STEP_SHIFT_W'(step_shift) + STEP_SHIFT_W'(norm_exponent - EXPONENT_FLOOR);

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      norm_re       <= '0;
      norm_im       <= '0;
      norm_exponent <= EXPONENT_FLOOR;
      step_right    <= '0;
    end else if (norm_update) begin
      norm_re       <= normalize(f_re, exponent);
      norm_im       <= normalize(f_im, exponent);
      norm_exponent <= exponent;
      step_right    <= step_right_next;
    end
  end

  // --------------------------------------------------------------------------
  // Step
  // --------------------------------------------------------------------------
  // The gradient is moved left by STEP_LEFT and shifted right by step_right,
  // with half of the last kept bit added first, which rounds to nearest with
  // halves up and is exact where the net shift is to the left. The half
  // matters only where it lies above the STEP_LEFT zero bits, so it is added
  // to the gradient products as they are formed, in the cycle before the
  // step, with the shift that step_right takes at the end of that cycle.
  logic signed [STEP_SHIFTED_W-1:0] gradient_re;
  logic signed [STEP_SHIFTED_W-1:0] gradient_im;

  function automatic logic signed [Z_ACC_W-1:0] clamp_step(
      input logic signed [STEP_SHIFTED_W-1:0] value);
    if (value > STEP_SHIFTED_W'(STEP_MAX)) begin
      return Z_ACC_W'(STEP_MAX);
    end
    if (value < -STEP_SHIFTED_W'(STEP_MAX)) begin
      return -Z_ACC_W'(STEP_MAX);
    end
    return Z_ACC_W'(value);
  endfunction

  always_comb begin
    rounding = '0;
    if (step_right_next > STEP_SHIFT_W'(STEP_LEFT)) begin
      rounding = PRODUCT_W'(1) <<< (step_right_next - STEP_SHIFT_W'(STEP_LEFT + 1));
    end
    gradient_re = (STEP_SHIFTED_W'(gradient_rr) + STEP_SHIFTED_W'(gradient_ii)) <<< STEP_LEFT;
    gradient_im = (STEP_SHIFTED_W'(gradient_ir) - STEP_SHIFTED_W'(gradient_ri)) <<< STEP_LEFT;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      step_re <= '0;
      step_im <= '0;
    end else if (step_write && step_adapt) begin
      step_re <= clamp_step(gradient_re >>> step_right);
      step_im <= clamp_step(gradient_im >>> step_right);
    end else if (step_write) begin
      step_re <= '0;
      step_im <= '0;
    end
  end

endmodule
