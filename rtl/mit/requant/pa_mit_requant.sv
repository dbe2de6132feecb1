// ============================================================================
// pa_mit_requant.sv : gain, rounding and saturation to 4-bit samples
// ============================================================================

module pa_mit_requant
  import pa_mit_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pa_mit_stream_if.sink   in_stream,
          pa_mit_stream_if.source out_stream,
          pa_mit_requant_if.unit  unit
);

  localparam int MANTISSA_W = 16;
  localparam int MANTISSA_FRAC = 15;
  localparam int OCTAVE_W = GAIN_W - GAIN_FRAC;
  localparam int PRODUCT_W = STREAM_W + MANTISSA_W;
  localparam int MAGNITUDE_W = 12;
  localparam int STEP_OUT_W = 14;
  localparam int SUM_GAIN_W = STEP_OUT_W + 1;
  localparam int SQUARE_W = 2 * STREAM_W;
  localparam int POWER_W = SQUARE_W - 8;
  localparam int ROUND_FRAC = 4;
  localparam int LAST = 4;
  localparam int HALF_W = 8;
  localparam int PARTIAL_W = STREAM_W + HALF_W;

  localparam logic [PRODUCT_W-1:0] LOOP_LIMIT = (1 << MAGNITUDE_W) - 1;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = 1 << (ROUND_FRAC - 1);
  localparam logic [PRODUCT_W-1:0] OUT_LIMIT = OUT_MAX;
  localparam logic signed [OUT_W-1:0] OUT_ZERO = '0;

  // --------------------------------------------------------------------------
  // Settings in force
  // --------------------------------------------------------------------------
  pa_mit_gain_mode_e                   mode;
  logic              [   PERIOD_W-1:0] period;
  logic              [LOOP_STEP_W-1:0] step;
  logic              [   TARGET_W-1:0] target;
  logic                                enable;
  logic                                arrive;
  logic                                take;
  logic                                restart;
  logic                                set_gain;

  assign arrive   = in_stream.valid && !unit.load;
  assign take     = arrive && in_stream.apply && !in_stream.empty;
  assign restart  = unit.load || (take && (!enable || !unit.port_enable));
  assign set_gain = restart || (take && unit.cfg.mode == GAIN_SET);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode   <= GAIN_RUN;
      period <= '0;
      step   <= '0;
      target <= '0;
      enable <= 1'b0;
    end else if (unit.load || take) begin
      mode   <= unit.cfg.mode;
      period <= unit.cfg.period;
      step   <= unit.cfg.step;
      target <= unit.cfg.target;
      enable <= unit.port_enable;
    end
  end

  // --------------------------------------------------------------------------
  // Gain in force
  // --------------------------------------------------------------------------
  // A loop step comes into force as its sample arrives, in the same cycle as
  // the table lookup, so that the next multiply already uses it.
  logic                         update_ready;
  logic signed [STEP_OUT_W-1:0] update;
  logic                         apply_update;
  logic signed [SUM_GAIN_W-1:0] gain_sum;
  logic signed [    GAIN_W-1:0] gain_next;
  logic signed [    GAIN_W-1:0] gain;
  logic        [MANTISSA_W-1:0] mantissa_next;
  logic        [MANTISSA_W-1:0] mantissa;
  logic signed [  OCTAVE_W-1:0] octave;

  assign apply_update = arrive && !take && update_ready;
  assign gain_sum     = SUM_GAIN_W'(gain) + SUM_GAIN_W'(update);

  always_comb begin
    if (set_gain) begin
      gain_next = unit.cfg.gain;
    end else if (gain_sum < SUM_GAIN_W'(GAIN_MIN)) begin
      gain_next = GAIN_W'(GAIN_MIN);
    end else if (gain_sum > SUM_GAIN_W'(GAIN_MAX)) begin
      gain_next = GAIN_W'(GAIN_MAX);
    end else begin
      gain_next = GAIN_W'(gain_sum);
    end
  end

  pa_mit_gain_table u_table (
      .fraction(gain_next[GAIN_FRAC-1:0]),
      .mantissa(mantissa_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain     <= '0;
      mantissa <= MANTISSA_W'(1 << MANTISSA_FRAC);
      octave   <= '0;
    end else if (set_gain || apply_update) begin
      gain     <= gain_next;
      mantissa <= mantissa_next;
      octave   <= OCTAVE_W'(gain_next >>> GAIN_FRAC);
    end
  end

  assign unit.gain = gain;

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------
  // A load empties every stage and keeps the window marks.
  logic [LAST:1] valid_pipe;
  logic [LAST:1] empty_pipe;
  logic [LAST:1] blank_pipe;
  logic [LAST:1] active_pipe;
  logic [LAST:1] loop_pipe;
  logic [LAST:1] apply_pipe;
  logic [LAST:1] window_pipe;
  logic          enable_now;
  logic          active_in;

  assign enable_now = take ? unit.port_enable : enable;
  assign active_in  = arrive && enable_now && !in_stream.empty && !in_stream.blank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe  <= '0;
      empty_pipe  <= '0;
      blank_pipe  <= '0;
      active_pipe <= '0;
      loop_pipe   <= '0;
      apply_pipe  <= '0;
      window_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAST-1:1], in_stream.valid};
      empty_pipe <= {empty_pipe[LAST-1:1], in_stream.empty} | {LAST{unit.load}};
      blank_pipe <= {blank_pipe[LAST-1:1], in_stream.blank && enable_now};
      active_pipe <= {active_pipe[LAST-1:1], active_in} & {LAST{!unit.load}};
      loop_pipe   <= {loop_pipe[LAST-1:1], active_in && (take ? unit.cfg.mode : mode) == GAIN_RUN}
                   & {LAST{!unit.load}};
      apply_pipe <= {apply_pipe[LAST-1:1], take} & {LAST{!unit.load}};
      window_pipe <= {window_pipe[LAST-1:1], in_stream.valid && in_stream.window};
    end
  end

  // --------------------------------------------------------------------------
  // Multiply, one component a cycle
  // --------------------------------------------------------------------------
  // The multipliers take magnitudes, so no product needs negating. Each
  // product is formed as two partial products in one stage and added in the
  // next, because a whole 16 x 16 multiply does not close at the slow corner
  // in one cycle. I takes the multipliers in stage 1 and Q in stage 2, and
  // each later register holds I for one cycle and then Q.
  logic [ STREAM_W-1:0] factor;
  logic                 factor_negative;
  logic [ STREAM_W-1:0] magnitude_q_1;
  logic                 negative_q_1;
  logic [PARTIAL_W-1:0] product_low;
  logic [PARTIAL_W-1:0] product_high;
  logic                 product_negative;
  logic [PARTIAL_W-1:0] square_low;
  logic [PARTIAL_W-1:0] square_high;
  logic [ SQUARE_W-1:0] square;
  logic [ SQUARE_W-1:0] square_i;

  function automatic logic [STREAM_W-1:0] absolute(input logic signed [STREAM_W-1:0] value);
    return unsigned'(value[STREAM_W-1] ? -value : value);
  endfunction

  always_ff @(posedge clk) begin
    if (in_stream.valid) begin
      factor          <= absolute(in_stream.i);
      factor_negative <= in_stream.i[STREAM_W-1];
      magnitude_q_1   <= absolute(in_stream.q);
      negative_q_1    <= in_stream.q[STREAM_W-1];
    end else if (valid_pipe[1]) begin
      factor          <= magnitude_q_1;
      factor_negative <= negative_q_1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1] || valid_pipe[2]) begin
      product_low      <= factor * mantissa[HALF_W-1:0];
      product_high     <= factor * mantissa[MANTISSA_W-1:HALF_W];
      product_negative <= factor_negative;
      square_low       <= factor * factor[HALF_W-1:0];
      square_high      <= factor * factor[STREAM_W-1:HALF_W];
    end
    if (valid_pipe[2]) begin
      square_i <= square;
    end
  end

  assign square = SQUARE_W'(square_low) + {square_high, HALF_W'(0)};

  // --------------------------------------------------------------------------
  // Scale, round and saturate
  // --------------------------------------------------------------------------
  // The magnitude keeps ROUND_FRAC fraction bits of an output step before
  // rounding, and the gain loop takes it from there.
  logic        [  PRODUCT_W-1:0] magnitude;
  logic                          negative;
  logic        [  PRODUCT_W-1:0] rounded;
  logic                          saturate;
  logic        [      OUT_W-1:0] output_magnitude;
  logic signed [      OUT_W-1:0] output_value;
  logic signed [      OUT_W-1:0] output_i_4;
  logic                          saturated_i_4;
  logic        [MAGNITUDE_W-1:0] loop_i_4;
  logic        [MAGNITUDE_W-1:0] loop_q;
  logic        [    POWER_W-1:0] power_4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2] || valid_pipe[3]) begin
      magnitude <= (PRODUCT_W'(product_low) + {product_high, HALF_W'(0)})
                   >> (MANTISSA_FRAC + STREAM_FRAC - ROUND_FRAC - int'(octave));
      negative <= product_negative;
    end
  end

  function automatic logic [MAGNITUDE_W-1:0] clamp_loop(input logic [PRODUCT_W-1:0] value);
    return (value > LOOP_LIMIT) ? '1 : MAGNITUDE_W'(value);
  endfunction

  always_comb begin
    rounded          = (magnitude + ROUND_HALF) >> ROUND_FRAC;
    saturate         = rounded > OUT_LIMIT;
    output_magnitude = saturate ? OUT_W'(OUT_MAX) : OUT_W'(rounded);
    output_value     = negative ? -signed'(output_magnitude) : signed'(output_magnitude);
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      output_i_4    <= output_value;
      saturated_i_4 <= saturate;
      loop_i_4      <= clamp_loop(magnitude);
      power_4       <= POWER_W'((square_i + square) >> 8);
    end
  end

  assign loop_q = clamp_loop(magnitude);

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  logic pass_4;
  logic empty_4;

  assign empty_4 = empty_pipe[LAST] || unit.load;
  assign pass_4  = active_pipe[LAST] && !unit.load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_stream.valid  <= 1'b0;
      out_stream.i      <= '0;
      out_stream.q      <= '0;
      out_stream.blank  <= 1'b0;
      out_stream.empty  <= 1'b0;
      out_stream.apply  <= 1'b0;
      out_stream.window <= 1'b0;
    end else begin
      out_stream.valid  <= valid_pipe[LAST];
      out_stream.i      <= pass_4 ? output_i_4 : OUT_ZERO;
      out_stream.q      <= pass_4 ? output_value : OUT_ZERO;
      out_stream.blank  <= valid_pipe[LAST] && (empty_4 || blank_pipe[LAST]);
      out_stream.empty  <= valid_pipe[LAST] && empty_4;
      out_stream.apply  <= apply_pipe[LAST] && !unit.load;
      out_stream.window <= window_pipe[LAST];
    end
  end

  // --------------------------------------------------------------------------
  // Gain loop
  // --------------------------------------------------------------------------
  pa_mit_requant_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (unit.load || take),
      .arrive      (arrive),
      .add_valid   (loop_pipe[LAST] && !unit.load),
      .magnitude_i (loop_i_4),
      .magnitude_q (loop_q),
      .period      (period),
      .step        (step),
      .target      (target),
      .update_ready(update_ready),
      .update      (update)
  );

  // --------------------------------------------------------------------------
  // Window figures
  // --------------------------------------------------------------------------
  logic [FIG_POWER_W-1:0] power_sum;
  logic [FIG_COUNT_W-1:0] saturated_count;
  logic [FIG_POWER_W-1:0] power_next;
  logic [FIG_COUNT_W-1:0] saturated_next;

  assign power_next     = power_sum + (pass_4 ? FIG_POWER_W'(power_4) : '0);
  assign saturated_next = saturated_count + FIG_COUNT_W'(pass_4 && (saturated_i_4 || saturate));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_sum       <= '0;
      saturated_count <= '0;
      unit.snapshot   <= '0;
    end else if (window_pipe[LAST]) begin
      unit.snapshot   <= '{power: power_next, saturated: saturated_next, gain: gain};
      power_sum       <= '0;
      saturated_count <= '0;
    end else begin
      power_sum       <= power_next;
      saturated_count <= saturated_next;
    end
  end

endmodule
