// ============================================================================
// pa_trk_lane_acc.sv : six saturating complex accumulators
// ============================================================================

module pa_trk_lane_acc
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Load and start
    input logic             load,
    input pa_trk_lane_acc_t restore,
    input logic             start,

    // Wiped samples
    input logic                        valid,
    input logic                        last,
    input logic signed [   WIPE_W-1:0] wipe_i,
    input logic signed [   WIPE_W-1:0] wipe_q,
    input logic        [ NUM_SUMS-1:0] replica,
    input logic        [NUM_COMPS-1:0] enable,

    // Finished interval
    output logic                            dump_valid,
    output pa_trk_sum_t      [NUM_SUMS-1:0] dump_sums,
    output logic                            dump_sat,
    output pa_trk_lane_acc_t                state
);

  localparam int HIGH_W = ACC_W - WIPE_W;
  localparam logic [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam logic [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Saturating add
  // --------------------------------------------------------------------------
  // Only the low WIPE_W bits take a real add. The upper part moves by -1, 0
  // or +1, and both neighbours are formed from the register in parallel, so
  // the carry of the short add only selects. A clamp can only follow a step
  // from the largest or smallest upper part. Bit ACC_W of the result flags a
  // clamp.
  function automatic logic [ACC_W:0] saturating_add(input logic signed [ACC_W-1:0] sum,
                                                    input logic signed [WIPE_W-1:0] value,
                                                    input logic negate);
    logic [WIPE_W-1:0] operand;
    logic [  WIPE_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_plus;
    logic [HIGH_W-1:0] high_minus;
    operand    = unsigned'(value) ^ {WIPE_W{negate}};
    low        = {1'b0, sum[WIPE_W-1:0]} + {1'b0, operand} + (WIPE_W + 1)'(negate);
    high       = sum[ACC_W-1:WIPE_W];
    high_plus  = high + HIGH_W'(1);
    high_minus = high - HIGH_W'(1);
    case ({
      operand[WIPE_W-1], low[WIPE_W]
    })
      2'b01: begin
        if (high == HIGH_MAX) begin
          return {1'b1, ACC_W'(ACC_MAX)};
        end
        return {1'b0, high_plus, low[WIPE_W-1:0]};
      end
      2'b10: begin
        if (high == HIGH_MIN) begin
          return {1'b1, ACC_W'(ACC_MIN)};
        end
        return {1'b0, high_minus, low[WIPE_W-1:0]};
      end
      default: return {1'b0, high, low[WIPE_W-1:0]};
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Sums
  // --------------------------------------------------------------------------
  // The last sample of an interval goes to the dump register straight from
  // the adders, and the sums restart from zero behind it. Clearing at the
  // adders' output keeps the wide clear off the front of the carry chains.
  pa_trk_sum_t [NUM_SUMS-1:0] sums_q;
  logic                       sat_q;
  logic                       finish;
  logic        [NUM_SUMS-1:0] add;
  logic        [NUM_SUMS-1:0] clamped;
  pa_trk_sum_t [NUM_SUMS-1:0] sums_next;
  pa_trk_sum_t [NUM_SUMS-1:0] sums_final;

  assign finish = valid && last;

  always_comb begin
    logic [ACC_W:0] result_i;
    logic [ACC_W:0] result_q;
    for (int k = 0; k < NUM_SUMS; k++) begin
      add[k]         = valid && enable[k/NUM_TAPS];
      result_i       = saturating_add(sums_q[k].i, wipe_i, replica[k]);
      result_q       = saturating_add(sums_q[k].q, wipe_q, replica[k]);
      sums_next[k].i = signed'(result_i[ACC_W-1:0]);
      sums_next[k].q = signed'(result_q[ACC_W-1:0]);
      sums_final[k]  = add[k] ? sums_next[k] : sums_q[k];
      clamped[k]     = add[k] && (result_i[ACC_W] || result_q[ACC_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums_q <= '0;
      sat_q  <= 1'b0;
    end else if (load) begin
      if (start) begin
        sums_q <= '0;
      end else begin
        sums_q <= restore.sums;
      end
      sat_q <= start ? 1'b0 : restore.sat;
    end else begin
      for (int k = 0; k < NUM_SUMS; k++) begin
        if (finish) begin
          sums_q[k] <= '0;
        end else if (add[k]) begin
          sums_q[k] <= sums_next[k];
        end
      end
      sat_q <= !finish && (sat_q || (|clamped));
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign dump_valid = finish;
  assign dump_sums  = sums_final;
  assign dump_sat   = sat_q || (|clamped);

  always_comb begin
    state      = '0;
    state.sat  = sat_q;
    state.sums = sums_q;
  end

endmodule
