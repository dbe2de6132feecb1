// ============================================================================
// pa_mit_notch.sv : complex adaptive notch stage
// ============================================================================

module pa_mit_notch
  import pa_mit_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pa_mit_stream_if.sink   in_stream,
          pa_mit_stream_if.source out_stream,
          pa_mit_notch_if.unit    unit
);

  localparam int HALF_W = 12;
  localparam int OPERAND_A_W = ZH_W;
  localparam int OPERAND_B_W = HALF_W + 1;
  localparam int PRODUCT_W = OPERAND_A_W + OPERAND_B_W;
  localparam int MULTIPLIERS = 4;
  localparam int DELTA_W = POLE_W + 1;
  localparam int FULL_W = F_W + 1;
  localparam int PREDICTION_W = ZH_W + F_W + 1;
  localparam int FIRST = 3;
  localparam int LAST = 7;
  localparam int FRAME_STEPS = LAST - FIRST + 1;

  localparam logic signed [STREAM_W-1:0] STREAM_MAX = (1 <<< (STREAM_W - 1)) - 1;
  localparam logic signed [FULL_W-1:0] FULL_MAX = FULL_W'(STREAM_MAX);
  localparam logic signed [PREDICTION_W-1:0] PREDICTION_HALF = PREDICTION_W'(1) <<< (Z_FRAC - 1);

  typedef struct packed {
    logic valid;
    logic empty;
    logic blank;
    logic apply;
    logic window;
    logic taken;
    logic mark;
    logic run;
    logic clear;
    logic load_z;
  } entry_t;

  // --------------------------------------------------------------------------
  // Settings in force
  // --------------------------------------------------------------------------
  // A marked sample reads the pending settings until the end of its cycle
  // u + 2, and the settings in force change then. The frames of earlier
  // samples still run in those cycles and must see the old values.
  pa_mit_notch_mode_e              mode_force;
  logic                            freeze_force;
  logic               [POLE_W-1:0] pole_force;
  logic               [STEP_W-1:0] step_force;
  logic               [LOCK_W-1:0] lock_on_force;
  logic               [LOCK_W-1:0] lock_off_force;
  logic                            enable_force;
  logic                            load_settings;
  entry_t                          entry_1;
  entry_t                          entry_2;

  assign load_settings = unit.load || (entry_2.mark && entry_2.taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_force     <= NOTCH_OFF;
      freeze_force   <= 1'b0;
      pole_force     <= POLE_W'(MIN_POLE);
      step_force     <= '0;
      lock_on_force  <= '0;
      lock_off_force <= '0;
      enable_force   <= 1'b0;
    end else if (load_settings) begin
      mode_force     <= unit.cfg.mode;
      freeze_force   <= unit.cfg.freeze;
      pole_force     <= unit.cfg.pole;
      step_force     <= unit.cfg.step;
      lock_on_force  <= unit.cfg.lock_on;
      lock_off_force <= unit.cfg.lock_off;
      enable_force   <= unit.port_enable;
    end
  end

  // --------------------------------------------------------------------------
  // Input
  // --------------------------------------------------------------------------
  // A sample that enters in the cycle of a load, or that is inside the stage
  // then, leaves as an empty sample and changes no state.
  logic                       run_before;
  logic                       run_after;
  logic                       mark_in;
  entry_t                     entry_in;
  logic signed [ DELTA_W-1:0] delta_in;
  logic signed [ DELTA_W-1:0] delta_1;
  logic signed [STREAM_W-1:0] x_re;
  logic signed [STREAM_W-1:0] x_im;

  assign run_before = enable_force && mode_force != NOTCH_OFF;
  assign run_after  = unit.port_enable && unit.cfg.mode != NOTCH_OFF;
  assign mark_in    = in_stream.valid && !in_stream.empty && in_stream.apply;

  always_comb begin
    entry_in        = '0;
    entry_in.valid  = in_stream.valid;
    entry_in.empty  = in_stream.empty;
    entry_in.blank  = in_stream.blank;
    entry_in.apply  = in_stream.apply;
    entry_in.window = in_stream.window;
    entry_in.taken  = in_stream.valid && !in_stream.empty;
    entry_in.mark   = mark_in;
    entry_in.run    = mark_in ? run_after : run_before;
    delta_in        = '0;
    if (mark_in) begin
      entry_in.clear  = !(run_before && run_after);
      entry_in.load_z = !(run_before && run_after) || unit.cfg.freeze;
      if (run_before && run_after) begin
        delta_in = signed'(DELTA_W'(unit.cfg.pole) - DELTA_W'(pole_force));
      end
    end
  end

  function automatic entry_t drop_entry(input entry_t value);
    entry_t dropped;
    dropped        = value;
    dropped.empty  = 1'b1;
    dropped.blank  = 1'b1;
    dropped.apply  = 1'b0;
    dropped.taken  = 1'b0;
    dropped.mark   = 1'b0;
    dropped.clear  = 1'b0;
    dropped.load_z = 1'b0;
    return dropped;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_1 <= '0;
      entry_2 <= '0;
      delta_1 <= '0;
    end else if (unit.load) begin
      entry_1 <= drop_entry(entry_in);
      entry_2 <= drop_entry(entry_1);
    end else begin
      entry_1 <= entry_in;
      entry_2 <= entry_1;
      delta_1 <= delta_in;
    end
  end

  // The sample is held until the next strobe, which is at least five cycles
  // away, so the filter and the removed power read it after it has gone.
  always_ff @(posedge clk) begin
    if (in_stream.valid) begin
      x_re <= in_stream.i;
      x_im <= in_stream.q;
    end
  end

  // --------------------------------------------------------------------------
  // Prediction rescale
  // --------------------------------------------------------------------------
  logic signed [F_W-1:0] prediction_re;
  logic signed [F_W-1:0] prediction_im;
  logic signed [F_W-1:0] rescaled_re;
  logic signed [F_W-1:0] rescaled_im;
  logic                  rescale_1;
  logic                  clear_1;

  assign rescale_1 = entry_1.mark && !entry_1.clear && delta_1 != 0 && !unit.load;
  assign clear_1   = entry_1.mark && entry_1.clear && !unit.load;

  // Both directions are one right shift of the value moved left by the
  // largest change of s.
  localparam int MAX_RESCALE = MAX_POLE - MIN_POLE;
  localparam int RESCALE_W = F_W + MAX_RESCALE;

  logic [DELTA_W:0] rescale_right;

  assign rescale_right = $unsigned((DELTA_W + 1)'(MAX_RESCALE) - (DELTA_W + 1)'(delta_1));
  assign rescaled_re   = F_W'((RESCALE_W'(prediction_re) <<< MAX_RESCALE) >>> rescale_right);
  assign rescaled_im   = F_W'((RESCALE_W'(prediction_im) <<< MAX_RESCALE) >>> rescale_right);

  // --------------------------------------------------------------------------
  // Filter and output
  // --------------------------------------------------------------------------
  logic                              take_2;
  logic                              contribute_2;
  pa_mit_notch_mode_e                mode_2;
  logic               [  POLE_W-1:0] pole_2;
  logic                              enable_2;
  logic signed        [     F_W-1:0] share_re;
  logic signed        [     F_W-1:0] share_im;
  logic signed        [  FULL_W-1:0] output_full_re;
  logic signed        [  FULL_W-1:0] output_full_im;
  logic signed        [STREAM_W-1:0] y_next_re;
  logic signed        [STREAM_W-1:0] y_next_im;
  logic signed        [     F_W-1:0] state_next_re;
  logic signed        [     F_W-1:0] state_next_im;
  logic                              lock_output;

  assign take_2       = entry_2.taken && !unit.load;
  assign contribute_2 = take_2 && entry_2.run && !entry_2.blank;

  // The settings of a sample are picked a cycle early, in u + 1, to keep the
  // mark's fanout off the filter path. Both sources hold until u + 2 unless
  // a load comes, and a load drops the sample.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_2   <= NOTCH_OFF;
      pole_2   <= POLE_W'(MIN_POLE);
      enable_2 <= 1'b0;
    end else begin
      mode_2   <= entry_1.mark ? unit.cfg.mode : mode_force;
      pole_2   <= entry_1.mark ? unit.cfg.pole : pole_force;
      enable_2 <= entry_1.mark ? unit.port_enable : enable_force;
    end
  end

  // 2^-s q rounded with halves up: the floor plus the first bit shifted out.
  function automatic logic signed [F_W-1:0] share(input logic signed [F_W-1:0] value,
                                                  input logic [POLE_W-1:0] pole);
    logic signed [F_W-1:0] floor_value;
    logic                  half;
    floor_value = value >>> pole;
    half        = value[pole-1];
    return floor_value + signed'(F_W'(half));
  endfunction

  function automatic logic signed [STREAM_W-1:0] clamp_stream(
      input logic signed [FULL_W-1:0] value);
    if (value > FULL_MAX) begin
      return STREAM_MAX;
    end
    if (value < -FULL_MAX) begin
      return -STREAM_MAX;
    end
    return STREAM_W'(value);
  endfunction

  assign share_re       = share(prediction_re, pole_2);
  assign share_im       = share(prediction_im, pole_2);
  assign output_full_re = FULL_W'(x_re) - FULL_W'(share_re);
  assign output_full_im = FULL_W'(x_im) - FULL_W'(share_im);
  assign y_next_re      = clamp_stream(output_full_re);
  assign y_next_im      = clamp_stream(output_full_im);
  assign state_next_re  = F_W'(x_re) + prediction_re - share_re;
  assign state_next_im  = F_W'(x_im) + prediction_im - share_im;

  logic signed [     F_W-1:0] state_re;
  logic signed [     F_W-1:0] state_im;
  logic signed [STREAM_W-1:0] y_re;
  logic signed [STREAM_W-1:0] y_im;

  // A blanked sample takes the share as its input, so f = q and y = 0.
  always_ff @(posedge clk) begin
    if (!rst_n || unit.load) begin
      state_re <= '0;
      state_im <= '0;
    end else if (take_2) begin
      if (!entry_2.run) begin
        state_re <= '0;
        state_im <= '0;
      end else if (entry_2.blank) begin
        state_re <= prediction_re;
        state_im <= prediction_im;
      end else begin
        state_re <= state_next_re;
        state_im <= state_next_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (contribute_2) begin
      y_re <= y_next_re;
      y_im <= y_next_im;
    end else if (take_2) begin
      y_re <= '0;
      y_im <= '0;
    end
  end

  // Output sample
  logic show_output;
  logic pass_input;

  always_comb begin
    show_output = 1'b0;
    pass_input  = 1'b0;
    if (!entry_2.empty && !entry_2.blank && enable_2) begin
      case (mode_2)
        NOTCH_OFF, NOTCH_MONITOR: pass_input = 1'b1;
        NOTCH_AUTO: begin
          show_output = lock_output;
          pass_input  = !lock_output;
        end
        default: show_output = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_stream.valid  <= 1'b0;
      out_stream.empty  <= 1'b0;
      out_stream.blank  <= 1'b0;
      out_stream.apply  <= 1'b0;
      out_stream.window <= 1'b0;
      out_stream.i      <= '0;
      out_stream.q      <= '0;
    end else if (unit.load) begin
      out_stream.valid  <= entry_2.valid;
      out_stream.empty  <= entry_2.valid;
      out_stream.blank  <= entry_2.valid;
      out_stream.apply  <= 1'b0;
      out_stream.window <= entry_2.window;
      out_stream.i      <= '0;
      out_stream.q      <= '0;
    end else begin
      out_stream.valid  <= entry_2.valid;
      out_stream.empty  <= entry_2.empty;
      out_stream.blank  <= entry_2.blank;
      out_stream.apply  <= entry_2.apply;
      out_stream.window <= entry_2.window;
      if (show_output) begin
        out_stream.i <= y_next_re;
        out_stream.q <= y_next_im;
      end else if (pass_input) begin
        out_stream.i <= x_re;
        out_stream.q <= x_im;
      end else begin
        out_stream.i <= '0;
        out_stream.q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------
  // Bit k of each vector belongs to the sample that entered in cycle
  // u = now - k. Strobes come at least five cycles apart, so each step below
  // serves one sample at a time. A load drops the state updates of every
  // frame in flight but lets the removed power and the window copies run on.
  // counted_at marks the samples whose removed power is added.
  logic [LAST:FIRST] valid_at;
  logic [LAST:FIRST] taken_at;
  logic [LAST:FIRST] active_at;
  logic [LAST:FIRST] blank_at;
  logic [LAST:FIRST] mark_at;
  logic [LAST:FIRST] window_at;
  logic [FIRST+2:FIRST] clear_at;
  logic [FIRST+1:FIRST] load_z_at;
  logic [LAST:FIRST] counted_at;
  logic keep;

  assign keep = !unit.load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_at <= '0;
      taken_at <= '0;
      active_at <= '0;
      blank_at <= '0;
      mark_at <= '0;
      window_at <= '0;
      clear_at <= '0;
      load_z_at <= '0;
      counted_at <= '0;
    end else begin
      valid_at <= {valid_at[LAST-1:FIRST], entry_2.valid};
      taken_at <= {taken_at[LAST-1:FIRST], entry_2.taken} & {FRAME_STEPS{keep}};
      active_at <= {active_at[LAST-1:FIRST], entry_2.taken && entry_2.run} & {FRAME_STEPS{keep}};
      blank_at <= {blank_at[LAST-1:FIRST], entry_2.blank};
      mark_at <= {mark_at[LAST-1:FIRST], entry_2.mark} & {FRAME_STEPS{keep}};
      window_at <= {window_at[LAST-1:FIRST], entry_2.window};
      clear_at <= {clear_at[FIRST+1:FIRST], entry_2.clear} & {$bits(clear_at) {keep}};
      load_z_at <= {load_z_at[FIRST], entry_2.load_z} & {$bits(load_z_at) {keep}};
      counted_at <= {counted_at[LAST-1:FIRST], contribute_2};
    end
  end

  // AUTO takes the lock state of cycle u' + 3 of the previous sample.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_output <= 1'b0;
    end else if (valid_at[3]) begin
      lock_output <= unit.locked;
    end
  end

  // --------------------------------------------------------------------------
  // Shared multipliers
  // --------------------------------------------------------------------------
  // Four multipliers serve, in turn, the real and the imaginary part of the
  // prediction (u + 3, u + 4), the squares of the candidate z (u + 5) and the
  // gradient (u + 6). Wider operands are split into a low part of HALF_W
  // bits and a signed high part.
  logic signed [       ZH_W-1:0] z_re;
  logic signed [       ZH_W-1:0] z_im;
  logic signed [       ZH_W-1:0] candidate_re;
  logic signed [       ZH_W-1:0] candidate_im;
  logic signed [     NORM_W-1:0] norm_re;
  logic signed [     NORM_W-1:0] norm_im;
  logic                          go_square;
  logic signed [OPERAND_A_W-1:0] operand_a    [MULTIPLIERS];
  logic signed [OPERAND_B_W-1:0] operand_b    [MULTIPLIERS];
  logic signed [  PRODUCT_W-1:0] product      [MULTIPLIERS];
  logic signed [  PRODUCT_W-1:0] addend       [MULTIPLIERS];
  logic signed [  PRODUCT_W-1:0] rounding;

  function automatic logic signed [OPERAND_B_W-1:0] low_part(input logic [HALF_W-1:0] value);
    return signed'({1'b0, value});
  endfunction

  function automatic logic signed [OPERAND_B_W-1:0] high_part(input logic signed [F_W-1:0] value);
    return OPERAND_B_W'(value >>> HALF_W);
  endfunction

  // The squares of a candidate or a load take the bound's go_square and win
  // over the other three uses. Those have a registered one-hot select for
  // each multiplier, set a cycle ahead, so that no decode and no wide fanout
  // delay the operands.
  localparam int USES = 3;
  localparam int USE_PREDICT_RE = 0;
  localparam int USE_PREDICT_IM = 1;
  localparam int USE_GRADIENT = 2;

  logic                          square_next;
  logic        [       USES-1:0] use_next;
  logic        [       USES-1:0] use_q             [MULTIPLIERS];
  logic signed [OPERAND_B_W-1:0] candidate_low_re;
  logic signed [OPERAND_B_W-1:0] candidate_low_im;
  logic signed [OPERAND_B_W-1:0] candidate_high_re;
  logic signed [OPERAND_B_W-1:0] candidate_high_im;
  logic signed [OPERAND_B_W-1:0] state_low_re;
  logic signed [OPERAND_B_W-1:0] state_low_im;
  logic signed [OPERAND_B_W-1:0] state_high_re;
  logic signed [OPERAND_B_W-1:0] state_high_im;

  always_comb begin
    square_next              = active_at[4] || load_z_at[4] || unit.load;
    use_next                 = '0;
    use_next[USE_PREDICT_RE] = !square_next && entry_2.valid;
    use_next[USE_PREDICT_IM] = !square_next && !entry_2.valid && valid_at[3];
    use_next[USE_GRADIENT]   = !square_next && !entry_2.valid && !valid_at[3] && valid_at[5];
  end

  for (genvar index = 0; index < MULTIPLIERS; index++) begin : g_use
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        use_q[index] <= '0;
      end else begin
        use_q[index] <= use_next;
      end
    end
  end

  function automatic logic signed [OPERAND_A_W-1:0] pick_a(
      input logic use_square, input logic [USES-1:0] use_now,
      input logic signed [OPERAND_A_W-1:0] square, input logic signed [OPERAND_A_W-1:0] predict_re,
      input logic signed [OPERAND_A_W-1:0] predict_im,
      input logic signed [OPERAND_A_W-1:0] gradient);
    return (square & signed'({OPERAND_A_W{use_square}}))
         | (predict_re & signed'({OPERAND_A_W{use_now[USE_PREDICT_RE]}}))
         | (predict_im & signed'({OPERAND_A_W{use_now[USE_PREDICT_IM]}}))
         | (gradient & signed'({OPERAND_A_W{use_now[USE_GRADIENT]}}));
  endfunction

  function automatic logic signed [OPERAND_B_W-1:0] pick_b(
      input logic use_square, input logic [USES-1:0] use_now,
      input logic signed [OPERAND_B_W-1:0] square, input logic signed [OPERAND_B_W-1:0] predict_re,
      input logic signed [OPERAND_B_W-1:0] predict_im,
      input logic signed [OPERAND_B_W-1:0] gradient);
    return (square & signed'({OPERAND_B_W{use_square}}))
         | (predict_re & signed'({OPERAND_B_W{use_now[USE_PREDICT_RE]}}))
         | (predict_im & signed'({OPERAND_B_W{use_now[USE_PREDICT_IM]}}))
         | (gradient & signed'({OPERAND_B_W{use_now[USE_GRADIENT]}}));
  endfunction

  assign candidate_low_re = low_part(candidate_re[HALF_W-1:0]);
  assign candidate_low_im = low_part(candidate_im[HALF_W-1:0]);
  assign candidate_high_re = high_part(F_W'(candidate_re));
  assign candidate_high_im = high_part(F_W'(candidate_im));
  assign state_low_re = low_part(state_re[HALF_W-1:0]);
  assign state_low_im = low_part(state_im[HALF_W-1:0]);
  assign state_high_re = high_part(state_re);
  assign state_high_im = high_part(state_im);

  assign operand_a[0] = pick_a(go_square, use_q[0], candidate_re, z_re, z_re, OPERAND_A_W'(y_re));
  assign operand_a[1] = pick_a(go_square, use_q[1], candidate_re, z_re, z_re, OPERAND_A_W'(y_im));
  assign operand_a[2] = pick_a(go_square, use_q[2], candidate_im, z_im, z_im, OPERAND_A_W'(y_im));
  assign operand_a[3] = pick_a(go_square, use_q[3], candidate_im, z_im, z_im, OPERAND_A_W'(y_re));
  assign operand_b[0] = pick_b(
      go_square, use_q[0], candidate_low_re, state_low_re, state_low_im, OPERAND_B_W'(norm_re)
  );
  assign operand_b[1] = pick_b(
      go_square, use_q[1], candidate_high_re, state_high_re, state_high_im, OPERAND_B_W'(norm_im)
  );
  assign operand_b[2] = pick_b(
      go_square, use_q[2], candidate_low_im, state_low_im, state_low_re, OPERAND_B_W'(norm_re)
  );
  assign operand_b[3] = pick_b(
      go_square, use_q[3], candidate_high_im, state_high_im, state_high_re, OPERAND_B_W'(norm_im)
  );

  // The rounding of the step joins the first product of each part of the
  // gradient.
  assign addend[0] = use_q[0][USE_GRADIENT] ? rounding : PRODUCT_W'(0);
  assign addend[1] = '0;
  assign addend[2] = use_q[2][USE_GRADIENT] ? rounding : PRODUCT_W'(0);
  assign addend[3] = '0;

  for (genvar index = 0; index < MULTIPLIERS; index++) begin : g_multiplier
    pa_mit_notch_mult #(
        .A_W(OPERAND_A_W),
        .B_W(OPERAND_B_W)
    ) u_multiplier (
        .clk    (clk),
        .a      (operand_a[index]),
        .b      (operand_b[index]),
        .addend (addend[index]),
        .product(product[index])
    );
  end

  // --------------------------------------------------------------------------
  // Prediction of the next sample
  // --------------------------------------------------------------------------
  logic signed [PREDICTION_W-1:0] prediction_sum;

  always_comb begin
    if (valid_at[4]) begin
      prediction_sum = PREDICTION_W'(product[0]) - PREDICTION_W'(product[2])
                     + ((PREDICTION_W'(product[1]) - PREDICTION_W'(product[3])) <<< HALF_W)
                     + PREDICTION_HALF;
    end else begin
      prediction_sum = PREDICTION_W'(product[0]) + PREDICTION_W'(product[2])
                     + ((PREDICTION_W'(product[1]) + PREDICTION_W'(product[3])) <<< HALF_W)
                     + PREDICTION_HALF;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || unit.load) begin
      prediction_re <= '0;
      prediction_im <= '0;
    end else if (clear_1) begin
      prediction_re <= '0;
      prediction_im <= '0;
    end else if (rescale_1) begin
      prediction_re <= rescaled_re;
      prediction_im <= rescaled_im;
    end else if (taken_at[4] && active_at[4] && !clear_at[4]) begin
      prediction_re <= F_W'(prediction_sum >>> Z_FRAC);
    end else if (taken_at[4]) begin
      prediction_re <= '0;
    end else if (taken_at[5] && active_at[5] && !clear_at[5]) begin
      prediction_im <= F_W'(prediction_sum >>> Z_FRAC);
    end else if (taken_at[5]) begin
      prediction_im <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Step and bound
  // --------------------------------------------------------------------------
  logic signed [Z_ACC_W-1:0] step_re;
  logic signed [Z_ACC_W-1:0] step_im;
  logic                      copy;
  pa_mit_z_t                 snapshot_z;
  logic        [ LOCK_W-1:0] snapshot_mean;
  logic                      snapshot_locked;
  logic                      locked;
  logic                      lock_changed;

  assign copy = valid_at[7] && window_at[7];

  pa_mit_notch_step #(
      .PRODUCT_W(PRODUCT_W)
  ) u_step (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (unit.load),
      .f_re           (state_re),
      .f_im           (state_im),
      .level_rescale  (rescale_1),
      .level_clear    (clear_1),
      .level_shift    (delta_1),
      .level_update   (active_at[4] && !blank_at[4] && !unit.load),
      .exponent_update(active_at[5] && !unit.load),
      .norm_update    (active_at[6] && !unit.load),
      .step_shift     (step_force),
      .gradient_rr    (product[0]),
      .gradient_ii    (product[1]),
      .gradient_ir    (product[2]),
      .gradient_ri    (product[3]),
      .step_write     (taken_at[7] && !unit.load),
      .step_adapt     (active_at[7] && !blank_at[7] && !mark_at[7] && !freeze_force),
      .rounding       (rounding),
      .norm_re        (norm_re),
      .norm_im        (norm_im),
      .step_re        (step_re),
      .step_im        (step_im)
  );

  pa_mit_notch_bound #(
      .PRODUCT_W(PRODUCT_W),
      .HALF_W   (HALF_W)
  ) u_bound (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (unit.load),
      .path_start     (active_at[4] || load_z_at[4]),
      .use_start      (load_z_at[4]),
      .mean_active    (active_at[4]),
      .mean_clear     (clear_at[4]),
      .z_start        (unit.cfg.z_start),
      .step_re        (step_re),
      .step_im        (step_im),
      .square_re_low  (product[0]),
      .square_re_high (product[1]),
      .square_im_low  (product[2]),
      .square_im_high (product[3]),
      .lock_on        (lock_on_force),
      .lock_off       (lock_off_force),
      .copy           (copy),
      .go_square      (go_square),
      .z_re           (z_re),
      .z_im           (z_im),
      .candidate_re   (candidate_re),
      .candidate_im   (candidate_im),
      .locked         (locked),
      .lock_changed   (lock_changed),
      .snapshot_z     (snapshot_z),
      .snapshot_mean  (snapshot_mean),
      .snapshot_locked(snapshot_locked)
  );

  // --------------------------------------------------------------------------
  // Removed power
  // --------------------------------------------------------------------------
  logic signed [REMOVED_W-1:0] removed_snapshot;

  pa_mit_notch_removed u_removed (
      .clk     (clk),
      .rst_n   (rst_n),
      .x_re    (x_re),
      .x_im    (x_im),
      .y_re    (y_re),
      .y_im    (y_im),
      .take_re (valid_at[FIRST]),
      .take_im (valid_at[FIRST+1]),
      .counted (counted_at[LAST]),
      .copy    (valid_at[LAST] && window_at[LAST]),
      .snapshot(removed_snapshot)
  );

  // --------------------------------------------------------------------------
  // Live values and snapshot
  // --------------------------------------------------------------------------
  assign unit.z.re             = Z_W'(z_re);
  assign unit.z.im             = Z_W'(z_im);
  assign unit.locked           = locked;
  assign unit.lock_changed     = lock_changed;
  assign unit.snapshot.z       = snapshot_z;
  assign unit.snapshot.z_mean  = snapshot_mean;
  assign unit.snapshot.locked  = snapshot_locked;
  assign unit.snapshot.removed = removed_snapshot;

endmodule
