// ============================================================================
// pa_mit_notch_bound.sv : z update, |z|^2 bound and lock detection
// ============================================================================

module pa_mit_notch_bound
  import pa_mit_pkg::*;
#(
    parameter int PRODUCT_W = 30,
    parameter int HALF_W    = 12
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        load,
    input  logic                        path_start,
    input  logic                        use_start,
    input  logic                        mean_active,
    input  logic                        mean_clear,
    input  pa_mit_z_t                   z_start,
    input  logic signed [  Z_ACC_W-1:0] step_re,
    input  logic signed [  Z_ACC_W-1:0] step_im,
    input  logic signed [PRODUCT_W-1:0] square_re_low,
    input  logic signed [PRODUCT_W-1:0] square_re_high,
    input  logic signed [PRODUCT_W-1:0] square_im_low,
    input  logic signed [PRODUCT_W-1:0] square_im_high,
    input  logic        [   LOCK_W-1:0] lock_on,
    input  logic        [   LOCK_W-1:0] lock_off,
    input  logic                        copy,
    output logic                        go_square,
    output logic signed [     ZH_W-1:0] z_re,
    output logic signed [     ZH_W-1:0] z_im,
    output logic signed [     ZH_W-1:0] candidate_re,
    output logic signed [     ZH_W-1:0] candidate_im,
    output logic                        locked,
    output logic                        lock_changed,
    output pa_mit_z_t                   snapshot_z,
    output logic        [   LOCK_W-1:0] snapshot_mean,
    output logic                        snapshot_locked
);

  localparam int LOW_BITS = Z_ACC_FRAC - Z_FRAC;
  localparam int SUM_W = Z_ACC_W + 1;
  localparam int SQUARE_W = 2 * ZH_W + 2;
  localparam int DELTA_W = 2 * Z_FRAC;
  localparam int SHIFT_W = $clog2(DELTA_W);
  localparam int LOCK_MEAN_W = LOCK_W + LOCK_SHIFT;

  localparam logic signed [SUM_W-1:0] CANDIDATE_MAX = SUM_W'((1 << Z_ACC_FRAC) - 1);
  localparam logic signed [SUM_W-1:0] CANDIDATE_MIN = -SUM_W'((1 << Z_ACC_FRAC) - (1 << LOW_BITS));
  localparam logic [SQUARE_W-1:0] BOUND = SQUARE_W'((64'd1 << (2 * Z_FRAC)) - (64'd1 << Z_FRAC));
  localparam logic [LOCK_W-1:0] MEAN_FULL = '1;

  // --------------------------------------------------------------------------
  // Path strobes
  // --------------------------------------------------------------------------
  // A load starts its own path at once, and drops the steps of any path in
  // flight, since the frames behind them are dropped too.
  logic go_sum;
  logic go_scale;
  logic mean_square;
  logic mean_sum;
  logic mean_scale;
  logic clear_square;
  logic clear_sum;
  logic clear_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go_square    <= 1'b0;
      go_sum       <= 1'b0;
      go_scale     <= 1'b0;
      mean_square  <= 1'b0;
      mean_sum     <= 1'b0;
      mean_scale   <= 1'b0;
      clear_square <= 1'b0;
      clear_sum    <= 1'b0;
      clear_scale  <= 1'b0;
    end else begin
      go_square    <= path_start || load;
      go_sum       <= go_square && !load;
      go_scale     <= go_sum && !load;
      mean_square  <= mean_active && !load;
      mean_sum     <= mean_square && !load;
      mean_scale   <= mean_sum && !load;
      clear_square <= mean_clear && !load;
      clear_sum    <= clear_square && !load;
      clear_scale  <= clear_sum && !load;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate
  // --------------------------------------------------------------------------
  logic signed [Z_ACC_W-1:0] z_acc_re;
  logic signed [Z_ACC_W-1:0] z_acc_im;
  logic signed [  SUM_W-1:0] sum_re;
  logic signed [  SUM_W-1:0] sum_im;
  logic signed [Z_ACC_W-1:0] candidate_acc_re;
  logic signed [Z_ACC_W-1:0] candidate_acc_im;

  function automatic logic signed [Z_ACC_W-1:0] clamp_candidate(
      input logic signed [SUM_W-1:0] value);
    if (value > CANDIDATE_MAX) begin
      return Z_ACC_W'(CANDIDATE_MAX);
    end
    if (value < CANDIDATE_MIN) begin
      return Z_ACC_W'(CANDIDATE_MIN);
    end
    return Z_ACC_W'(value);
  endfunction

  always_comb begin
    if (use_start || load) begin
      sum_re = SUM_W'(z_start.re) <<< LOW_BITS;
      sum_im = SUM_W'(z_start.im) <<< LOW_BITS;
    end else begin
      sum_re = SUM_W'(z_acc_re) + SUM_W'(step_re);
      sum_im = SUM_W'(z_acc_im) + SUM_W'(step_im);
    end
  end

  always_ff @(posedge clk) begin
    if (path_start || load) begin
      candidate_acc_re <= clamp_candidate(sum_re);
      candidate_acc_im <= clamp_candidate(sum_im);
    end
  end

  assign candidate_re = ZH_W'(candidate_acc_re >>> LOW_BITS);
  assign candidate_im = ZH_W'(candidate_acc_im >>> LOW_BITS);

  // --------------------------------------------------------------------------
  // Squared magnitude
  // --------------------------------------------------------------------------
  logic [SQUARE_W-1:0] square;
  logic                over;
  logic [  LOCK_W-1:0] mean_input;
  logic [ SHIFT_W-1:0] shift;

  // The leading zeros of delta give the shift of the scale-back, which is
  // stored in place of delta.
  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [DELTA_W-1:0] value);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(DELTA_W - 1);
    for (int bit_index = 0; bit_index < DELTA_W; bit_index++) begin
      if (value[bit_index]) begin
        count = SHIFT_W'(unsigned'(DELTA_W - 1 - bit_index));
      end
    end
    return count;
  endfunction

  function automatic logic [SHIFT_W-1:0] scale_shift(input logic [DELTA_W-1:0] value);
    return leading_zeros(value) == '0 ? SHIFT_W'(1) : leading_zeros(value);
  endfunction

  always_comb begin
    square = $unsigned(SQUARE_W'(square_re_low) + SQUARE_W'(square_im_low)
                       + (SQUARE_W'(square_re_high) <<< HALF_W)
                       + (SQUARE_W'(square_im_high) <<< HALF_W));
  end

  always_ff @(posedge clk) begin
    if (go_sum) begin
      over       <= square > BOUND;
      shift      <= scale_shift(DELTA_W'(square - BOUND));
      mean_input <= (square > BOUND) ? MEAN_FULL : square[2*Z_FRAC-1:Z_FRAC];
    end
  end

  // --------------------------------------------------------------------------
  // Radial scale-back
  // --------------------------------------------------------------------------
  // Each part is multiplied by 1 - 2^-k with 2^-k >= delta and rounded toward
  // zero, which keeps |z|^2 within the bound. k is at least 1, so a far
  // candidate is halved and keeps its angle instead of collapsing to zero.
  logic signed [ZH_W-1:0] scaled_re;
  logic signed [ZH_W-1:0] scaled_im;

  function automatic logic signed [ZH_W-1:0] scale_part(input logic signed [ZH_W-1:0] part,
                                                        input logic [SHIFT_W-1:0] amount);
    logic signed [ZH_W-1:0] floor_part;
    logic        [ZH_W-1:0] low_mask;
    logic                   round_up;
    floor_part = part >>> amount;
    low_mask   = ~({ZH_W{1'b1}} << amount);
    round_up   = !part[ZH_W-1] && |($unsigned(part) & low_mask);
    return part - floor_part - signed'(ZH_W'(round_up));
  endfunction

  assign scaled_re = scale_part(candidate_re, shift);
  assign scaled_im = scale_part(candidate_im, shift);

  // --------------------------------------------------------------------------
  // z in force
  // --------------------------------------------------------------------------
  logic signed [Z_ACC_W-1:0] z_next_re;
  logic signed [Z_ACC_W-1:0] z_next_im;

  always_comb begin
    z_next_re = z_acc_re;
    z_next_im = z_acc_im;
    if (go_scale && !load) begin
      if (over) begin
        z_next_re = Z_ACC_W'(scaled_re) <<< LOW_BITS;
        z_next_im = Z_ACC_W'(scaled_im) <<< LOW_BITS;
      end else begin
        z_next_re = candidate_acc_re;
        z_next_im = candidate_acc_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      z_acc_re <= '0;
      z_acc_im <= '0;
    end else begin
      z_acc_re <= z_next_re;
      z_acc_im <= z_next_im;
    end
  end

  assign z_re = ZH_W'(z_acc_re >>> LOW_BITS);
  assign z_im = ZH_W'(z_acc_im >>> LOW_BITS);

  // --------------------------------------------------------------------------
  // Mean of |z|^2 and lock state
  // --------------------------------------------------------------------------
  logic [LOCK_MEAN_W-1:0] mean;
  logic [LOCK_MEAN_W-1:0] mean_base;
  logic [LOCK_MEAN_W-1:0] mean_next;
  logic                   locked_next;
  logic [     LOCK_W-1:0] mean_value;

  always_comb begin
    mean_base   = clear_scale ? '0 : mean;
    mean_next   = mean;
    locked_next = locked;
    mean_value  = LOCK_W'(mean_base >> LOCK_SHIFT);
    if (load) begin
      mean_next   = '0;
      locked_next = 1'b0;
    end else if (go_scale && mean_scale) begin
      mean_next   = mean_base - (mean_base >> LOCK_SHIFT) + LOCK_MEAN_W'(mean_input);
      mean_value  = LOCK_W'(mean_next >> LOCK_SHIFT);
      locked_next = locked ? (mean_value >= lock_off) : (mean_value >= lock_on);
    end else if (go_scale && clear_scale) begin
      mean_next   = '0;
      locked_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean         <= '0;
      locked       <= 1'b0;
      lock_changed <= 1'b0;
    end else begin
      mean         <= mean_next;
      locked       <= locked_next;
      lock_changed <= locked_next != locked;
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot
  // --------------------------------------------------------------------------
  // The copy takes the values that the stage holds from the next cycle on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_z      <= '0;
      snapshot_mean   <= '0;
      snapshot_locked <= 1'b0;
    end else if (copy) begin
      snapshot_z.re   <= Z_W'(z_next_re >>> LOW_BITS);
      snapshot_z.im   <= Z_W'(z_next_im >>> LOW_BITS);
      snapshot_mean   <= LOCK_W'(mean_next >> LOCK_SHIFT);
      snapshot_locked <= locked_next;
    end
  end

endmodule
