// ============================================================================
// pa_mit_blank_detect.sv : blanker envelope, threshold, mean and run limit
// ============================================================================

module pa_mit_blank_detect
  import pa_mit_pkg::*;
#(
    localparam int POWER_IN_W = 2 * ADC_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sample_valid,
    input  logic signed [       ADC_W-1:0] sample_i,
    input  logic signed [       ADC_W-1:0] sample_q,
    input  logic                           restart,
    input  logic        [       ENV_W-1:0] mean_start,
    input  logic                           blank_on,
    input  logic                           adaptive,
    input  logic        [       ENV_W-1:0] threshold,
    input  logic        [    FACTOR_W-1:0] factor,
    input  logic        [MEAN_SHIFT_W-1:0] mean_shift,
    input  logic        [      HOLD_W-1:0] hold,
    input  logic        [       RUN_W-1:0] run_limit,
    input  logic                           enable,
    output logic                           flag_valid,
    output logic                           over,
    output logic                           full_scale,
    output logic        [  POWER_IN_W-1:0] power,
    output logic                           run_ended
);

  localparam int GAP_W = HOLD_W + 1;
  localparam int GAP_NONE = 1 << HOLD_W;
  localparam int FACTOR_FRAC = 4;
  localparam int PRODUCT_W = FACTOR_W + MEAN_W;
  localparam int DIFF_W = MEAN_W + 1;
  localparam int SQUARE_W = 2 * ADC_W;
  localparam int ADC_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int ADC_MIN = -(1 << (ADC_W - 1));
  localparam int RUN_MAX = (1 << RUN_W) - 1;

  // --------------------------------------------------------------------------
  // Detection state
  // --------------------------------------------------------------------------
  logic        [MEAN_W-1:0] mean;
  logic        [ GAP_W-1:0] gap;
  logic        [ RUN_W-1:0] run;
  logic                     escape;

  // --------------------------------------------------------------------------
  // Stage 1: magnitudes
  // --------------------------------------------------------------------------
  logic                     valid_1;
  logic signed [ ADC_W-1:0] i_1;
  logic signed [ ADC_W-1:0] q_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      i_1 <= sample_i;
      q_1 <= sample_q;
    end
  end

  // --------------------------------------------------------------------------
  // Envelope, threshold product and squares
  // --------------------------------------------------------------------------
  logic        [    ENV_W-1:0] magnitude_i;
  logic        [    ENV_W-1:0] magnitude_q;
  logic        [    ENV_W-1:0] larger;
  logic        [    ENV_W-1:0] smaller;
  logic        [    ENV_W-1:0] envelope_1;
  logic        [PRODUCT_W-1:0] product_1;
  logic signed [ SQUARE_W-1:0] square_i_1;
  logic signed [ SQUARE_W-1:0] square_q_1;
  logic                        full_scale_1;

  // |-512| = 512 still fits the unsigned envelope width.
  assign magnitude_i = unsigned'(i_1[ADC_W-1] ? -i_1 : i_1);
  assign magnitude_q = unsigned'(q_1[ADC_W-1] ? -q_1 : q_1);
  assign larger = (magnitude_i > magnitude_q) ? magnitude_i : magnitude_q;
  assign smaller = (magnitude_i > magnitude_q) ? magnitude_q : magnitude_i;
  assign envelope_1 = larger + (smaller >> 1);
  assign product_1 = PRODUCT_W'(factor) * PRODUCT_W'(mean);
  assign square_i_1 = SQUARE_W'(i_1) * SQUARE_W'(i_1);
  assign square_q_1 = SQUARE_W'(q_1) * SQUARE_W'(q_1);
  assign full_scale_1 = i_1 == ADC_W'(ADC_MIN) || i_1 == ADC_W'(ADC_MAX)
                     || q_1 == ADC_W'(ADC_MIN) || q_1 == ADC_W'(ADC_MAX);

  // The sample stays in stage 1 until the next strobe, so the power and the
  // full-scale flag are formed from it where the figures take them, in
  // stage 3, and need no registers of their own.
  assign power = unsigned'(square_i_1) + unsigned'(square_q_1);
  assign full_scale = full_scale_1;

  // --------------------------------------------------------------------------
  // Stage 2 registers
  // --------------------------------------------------------------------------
  logic                 valid_2;
  logic [    ENV_W-1:0] envelope_2;
  logic [PRODUCT_W-1:0] product_2;
  logic                 in_hold_2;
  logic                 at_limit_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_1) begin
      envelope_2 <= envelope_1;
      product_2  <= product_1;
      in_hold_2  <= (gap <= GAP_W'(hold));
      at_limit_2 <= (run_limit != '0) && ({1'b0, run} + 1'b1 >= {1'b0, run_limit});
    end
  end

  // --------------------------------------------------------------------------
  // Over decision and escape
  // --------------------------------------------------------------------------
  logic                     compare;
  logic                     above_half;
  logic                     in_window;
  logic                     limit_reached;
  logic                     over_2;
  logic                     adapt_2;
  logic                     escape_next;
  logic        [ RUN_W-1:0] run_next;
  logic signed [DIFF_W-1:0] difference;
  logic        [MEAN_W-1:0] delta_2;

  // An escape lasts while the envelope is above half the threshold. Ending
  // it at the threshold itself left the mean just at a tone's envelope, whose
  // ripple then started a new run at once, so the port stayed blanked.
  always_comb begin
    if (adaptive) begin
      compare = PRODUCT_W'({envelope_2, (FACTOR_FRAC + MEAN_FRAC)'(0)}) > product_2;
      above_half = (PRODUCT_W + 1)'({envelope_2, (FACTOR_FRAC + MEAN_FRAC + 1)'(0)})
                 > (PRODUCT_W + 1)'(product_2);
    end else begin
      compare    = envelope_2 > threshold;
      above_half = {envelope_2, 1'b0} > (ENV_W + 1)'(threshold);
    end
    compare       = compare && blank_on;
    above_half    = above_half && blank_on;
    in_window     = compare || in_hold_2;
    limit_reached = !escape && in_window && at_limit_2;

    if (escape || limit_reached) begin
      over_2      = 1'b0;
      adapt_2     = 1'b1;
      run_next    = '0;
      escape_next = above_half;
    end else begin
      over_2      = compare;
      adapt_2     = !compare && !in_hold_2;
      run_next    = in_window ? ((run == RUN_W'(RUN_MAX)) ? run : run + 1'b1) : '0;
      escape_next = 1'b0;
    end
  end

  assign difference = signed'({1'b0, envelope_2, MEAN_FRAC'(0)}) - signed'({1'b0, mean});
  assign delta_2    = MEAN_W'(unsigned'(difference >>> mean_shift));

  // --------------------------------------------------------------------------
  // Gap, run and escape
  // --------------------------------------------------------------------------
  logic update_2;

  assign update_2 = valid_2 && enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap    <= GAP_W'(GAP_NONE);
      run    <= '0;
      escape <= 1'b0;
    end else if (restart) begin
      gap    <= GAP_W'(GAP_NONE);
      run    <= '0;
      escape <= 1'b0;
    end else if (update_2) begin
      gap    <= over_2 ? GAP_W'(1) : ((gap == GAP_W'(GAP_NONE)) ? gap : gap + 1'b1);
      run    <= run_next;
      escape <= escape_next;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: mean update and results
  // --------------------------------------------------------------------------
  logic              adapt_3;
  logic [MEAN_W-1:0] delta_3;
  logic [MEAN_W-1:0] mean_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adapt_3    <= 1'b0;
      flag_valid <= 1'b0;
      run_ended  <= 1'b0;
    end else begin
      adapt_3    <= update_2 && adapt_2;
      flag_valid <= valid_2;
      run_ended  <= update_2 && limit_reached;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_2) begin
      delta_3 <= delta_2;
      over    <= enable && over_2;
    end
  end

  // The sum stays within 0 to 768 * 2^12, so its low bits are the mean.
  assign mean_sum = mean + delta_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean <= '0;
    end else if (restart) begin
      mean <= {mean_start, MEAN_FRAC'(0)};
    end else if (adapt_3) begin
      mean <= mean_sum;
    end
  end

endmodule
