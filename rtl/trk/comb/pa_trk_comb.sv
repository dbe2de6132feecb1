// ============================================================================
// pa_trk_comb.sv : dump scaling, rotation, combining and records
// ============================================================================

module pa_trk_comb
  import pa_trk_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          pa_trk_dump_if.comb dumps  [NUM_LANES],
          pa_trk_rec_if.comb  records
);

  // --------------------------------------------------------------------------
  // Types and record fields
  // --------------------------------------------------------------------------
  // A dump is read from its lane register in the first three phases, one tap
  // of both components a phase, and taken in the third. The fourth combines
  // the registered sums, and the record leaves in the cycle after it.
  typedef enum logic [1:0] {
    PHASE_PROMPT = 2'd0,
    PHASE_EARLY  = 2'd1,
    PHASE_LATE   = 2'd2,
    PHASE_CLOSE  = 2'd3
  } phase_e;

  typedef struct packed {
    logic signed [OUT_W-1:0] q;
    logic signed [OUT_W-1:0] i;
  } out_sum_t;

  localparam int BYTE_W = OUT_W / 2;
  localparam int HIGH_W = OUT_W + BYTE_W;
  localparam int LOW_W = HIGH_W + 1;
  localparam int COMB_W = OUT_W + 1;
  localparam int HEAD_TAG = 8;
  localparam int HEAD_SEQ = 16;
  localparam int FLAGS_EPOCH = 16;

  function automatic phase_e tap_phase(input int tap);
    case (tap)
      SUM_EARLY: return PHASE_EARLY;
      SUM_LATE:  return PHASE_LATE;
      default:   return PHASE_PROMPT;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Lane ports
  // --------------------------------------------------------------------------
  logic         [NUM_LANES-1:0] dump_valid;
  pa_trk_dump_t [NUM_LANES-1:0] dump_data;
  logic         [NUM_LANES-1:0] dump_take;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign dump_valid[l] = dumps[l].valid;
    assign dump_data[l]  = dumps[l].dump;
    assign dumps[l].take = dump_take[l];
  end

  // --------------------------------------------------------------------------
  // Lane selection
  // --------------------------------------------------------------------------
  // A dump is taken in its third phase and the next lane is chosen in the
  // fourth, so a dump starts every four cycles while dumps wait.
  logic                   busy_q;
  phase_e                 phase_q;
  logic   [NUM_LANES-1:0] select_q;
  logic   [NUM_LANES-1:0] take_q;
  logic   [NUM_LANES-1:0] lane_mask_q;
  logic                   closing;
  logic                   choose;
  logic   [NUM_LANES-1:0] lane_above;
  logic   [NUM_LANES-1:0] lane_pick;
  logic   [NUM_LANES-1:0] lane_winner;
  logic   [  SHIFT_W-1:0] shift_next;
  logic   [    ROT_W-1:0] rotation_next;
  logic   [  SHIFT_W-1:0] shift_q;
  logic   [    ROT_W-1:0] rotation_q;

  assign closing     = busy_q && (phase_q == PHASE_CLOSE);
  assign choose      = !busy_q || closing;
  assign dump_take   = take_q;
  assign lane_above  = dump_valid & lane_mask_q;
  assign lane_pick   = |lane_above ? lane_above : dump_valid;
  assign lane_winner = lane_pick & (~lane_pick + NUM_LANES'(1));

  // The shift and rotation of the chosen dump are registered with the
  // choice, because they fan out to every bit of the scaling.
  always_comb begin
    shift_next    = '0;
    rotation_next = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_winner[l]) begin
        shift_next    = shift_next | dump_data[l].shift;
        rotation_next = rotation_next | dump_data[l].rotation;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (choose) begin
      shift_q    <= shift_next;
      rotation_q <= rotation_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      phase_q     <= PHASE_PROMPT;
      select_q    <= '0;
      lane_mask_q <= '1;
      take_q      <= '0;
    end else if (choose) begin
      busy_q   <= |dump_valid;
      phase_q  <= PHASE_PROMPT;
      select_q <= lane_winner;
      if (|dump_valid) begin
        lane_mask_q <= ~((lane_winner << 1) - NUM_LANES'(1));
      end
      take_q <= '0;
    end else begin
      phase_q <= phase_e'(phase_q + 1'b1);
      take_q  <= (phase_q == PHASE_EARLY) ? select_q : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Selected dump
  // --------------------------------------------------------------------------
  pa_trk_dump_t                selected;
  pa_trk_sum_t  [NUM_TAPS-1:0] data_sums;
  pa_trk_sum_t  [NUM_TAPS-1:0] pilot_sums;
  pa_trk_sum_t                 data_sum;
  pa_trk_sum_t                 pilot_sum;

  always_comb begin
    selected = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (select_q[l]) begin
        selected = selected | dump_data[l];
      end
    end
  end

  assign data_sums  = selected.sums[COMP_DATA*NUM_TAPS+:NUM_TAPS];
  assign pilot_sums = selected.sums[COMP_PILOT*NUM_TAPS+:NUM_TAPS];

  always_comb begin
    data_sum  = data_sums[SUM_PROMPT];
    pilot_sum = pilot_sums[SUM_PROMPT];
    for (int t = 0; t < NUM_TAPS; t++) begin
      if (phase_q == tap_phase(t)) begin
        data_sum  = data_sums[t];
        pilot_sum = pilot_sums[t];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output shift and data rotation
  // --------------------------------------------------------------------------
  // Rotation by j^ROTATION swaps I and Q for odd values and negates after
  // the shift, so the rotated sums keep the symmetric limit.
  out_sum_t                   data_scaled;
  out_sum_t                   pilot_scaled;
  logic     [2*NUM_COMPS-1:0] clamped;

  pa_trk_comb_scale u_data_i (
      .value  (rotation_q[0] ? data_sum.q : data_sum.i),
      .shift  (shift_q),
      .negate (rotation_q[1] ^ rotation_q[0]),
      .result (data_scaled.i),
      .clamped(clamped[0])
  );

  pa_trk_comb_scale u_data_q (
      .value  (rotation_q[0] ? data_sum.i : data_sum.q),
      .shift  (shift_q),
      .negate (rotation_q[1]),
      .result (data_scaled.q),
      .clamped(clamped[1])
  );

  pa_trk_comb_scale u_pilot_i (
      .value  (pilot_sum.i),
      .shift  (shift_q),
      .negate (1'b0),
      .result (pilot_scaled.i),
      .clamped(clamped[2])
  );

  pa_trk_comb_scale u_pilot_q (
      .value  (pilot_sum.q),
      .shift  (shift_q),
      .negate (1'b0),
      .result (pilot_scaled.q),
      .clamped(clamped[3])
  );

  // --------------------------------------------------------------------------
  // Scaled sums
  // --------------------------------------------------------------------------
  out_sum_t [NUM_TAPS-1:0] data_q;
  out_sum_t [NUM_TAPS-1:0] pilot_q;
  logic                    out_sat_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      if (busy_q && phase_q == tap_phase(t)) begin
        data_q[t]  <= data_scaled;
        pilot_q[t] <= pilot_scaled;
      end
    end
    if (busy_q && !closing) begin
      out_sat_q <= |clamped || (out_sat_q && phase_q != PHASE_PROMPT);
    end
  end

  // --------------------------------------------------------------------------
  // Prompt product
  // --------------------------------------------------------------------------
  // Each product is taken as two partial products by the upper and lower
  // byte of the pilot value, registered before their sum. A whole 16 x 16
  // multiply, with its long final carry chain, does not fit one cycle.
  logic signed [HIGH_W-1:0] high_i_q;
  logic signed [HIGH_W-1:0] high_q_q;
  logic signed [ LOW_W-1:0] low_i_q;
  logic signed [ LOW_W-1:0] low_q_q;
  logic signed [   X_W-1:0] x_sum;
  logic        [   X_W-1:0] x_q;
  logic                     sign;

  function automatic logic signed [HIGH_W-1:0] high_product(input logic signed [OUT_W-1:0] data,
                                                            input logic [BYTE_W-1:0] pilot);
    return data * $signed(pilot);
  endfunction

  function automatic logic signed [LOW_W-1:0] low_product(input logic signed [OUT_W-1:0] data,
                                                          input logic [BYTE_W-1:0] pilot);
    return data * $signed({1'b0, pilot});
  endfunction

  assign x_sum = ((X_W'(high_i_q) + X_W'(high_q_q)) <<< BYTE_W) + X_W'(low_i_q) + X_W'(low_q_q);

  always_ff @(posedge clk) begin
    if (busy_q && phase_q == PHASE_EARLY) begin
      high_i_q <= high_product(data_q[SUM_PROMPT].i, pilot_q[SUM_PROMPT].i[OUT_W-1:BYTE_W]);
      high_q_q <= high_product(data_q[SUM_PROMPT].q, pilot_q[SUM_PROMPT].q[OUT_W-1:BYTE_W]);
      low_i_q  <= low_product(data_q[SUM_PROMPT].i, pilot_q[SUM_PROMPT].i[BYTE_W-1:0]);
      low_q_q  <= low_product(data_q[SUM_PROMPT].q, pilot_q[SUM_PROMPT].q[BYTE_W-1:0]);
    end
    if (busy_q && phase_q == PHASE_LATE) begin
      x_q <= selected.combine ? $unsigned(x_sum) : '0;
    end
  end

  assign sign = x_q[X_W-1];

  // --------------------------------------------------------------------------
  // Combined sums
  // --------------------------------------------------------------------------
  out_sum_t [NUM_TAPS-1:0] combined;
  logic     [NUM_TAPS-1:0] clamped_i;
  logic     [NUM_TAPS-1:0] clamped_q;

  function automatic logic [OUT_W:0] combine_part(input logic signed [OUT_W-1:0] pilot,
                                                  input logic signed [OUT_W-1:0] data,
                                                  input logic negate);
    logic signed [COMB_W-1:0] wide_pilot;
    logic signed [COMB_W-1:0] wide_data;
    logic signed [COMB_W-1:0] sum;
    wide_pilot = COMB_W'(pilot);
    wide_data  = COMB_W'(data);
    sum        = negate ? wide_pilot - wide_data : wide_pilot + wide_data;
    if (sum > COMB_W'(OUT_MAX)) begin
      return {1'b1, OUT_W'(OUT_MAX)};
    end else if (sum < -COMB_W'(OUT_MAX)) begin
      return {1'b1, -OUT_W'(OUT_MAX)};
    end
    return {1'b0, sum[OUT_W-1:0]};
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      {clamped_i[t], combined[t].i} = combine_part(pilot_q[t].i, data_q[t].i, sign);
      {clamped_q[t], combined[t].q} = combine_part(pilot_q[t].q, data_q[t].q, sign);
    end
  end

  // --------------------------------------------------------------------------
  // Record fields
  // --------------------------------------------------------------------------
  out_sum_t      [ NUM_TAPS-1:0] comb_q;
  logic                          comb_sat_q;
  logic          [CHANNEL_W-1:0] channel_q;
  logic          [    SEQ_W-1:0] seq_q;
  logic          [    TAG_W-1:0] tag_q;
  logic                          acc_sat_q;
  logic                          combine_q;
  logic                          data_en_q;
  logic                          pilot_en_q;
  pa_trk_stamp_t                 stamp_q;
  logic                          record_valid_q;

  always_ff @(posedge clk) begin
    if (|dump_take) begin
      channel_q  <= selected.channel;
      seq_q      <= selected.seq;
      tag_q      <= selected.tag;
      acc_sat_q  <= selected.acc_sat;
      combine_q  <= selected.combine;
      data_en_q  <= selected.data_en;
      pilot_en_q <= selected.pilot_en;
      stamp_q    <= selected.stamp;
    end
    if (closing) begin
      if (combine_q) begin
        comb_q <= combined;
      end else begin
        comb_q <= '0;
      end
      comb_sat_q <= combine_q && (|clamped_i || |clamped_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= closing;
    end
  end

  // --------------------------------------------------------------------------
  // Record
  // --------------------------------------------------------------------------
  pa_trk_record_t record_words;

  always_comb begin
    record_words                                  = '0;

    record_words[REC_HEAD][CHANNEL_W-1:0]         = channel_q;
    record_words[REC_HEAD][HEAD_TAG+:TAG_W]       = tag_q;
    record_words[REC_HEAD][HEAD_SEQ+:SEQ_W]       = seq_q;

    record_words[REC_FLAGS][FLAG_ACC_SAT]         = acc_sat_q;
    record_words[REC_FLAGS][FLAG_OUT_SAT]         = out_sat_q;
    record_words[REC_FLAGS][FLAG_COMB_SAT]        = comb_sat_q;
    record_words[REC_FLAGS][FLAG_SIGN]            = sign;
    record_words[REC_FLAGS][FLAG_COMBINE]         = combine_q;
    record_words[REC_FLAGS][FLAG_DATA]            = data_en_q;
    record_words[REC_FLAGS][FLAG_PILOT]           = pilot_en_q;
    record_words[REC_FLAGS][FLAGS_EPOCH+:EPOCH_W] = stamp_q.epoch;

    record_words[REC_X]                           = x_q;
    record_words[REC_SAMPLE]                      = stamp_q.sample;
    record_words[REC_CODE_FRAC]                   = stamp_q.code_frac;
    record_words[REC_CARR_CYCLES]                 = stamp_q.carr_cycles;
    record_words[REC_CARR_FRAC]                   = stamp_q.carr_frac;

    for (int t = 0; t < NUM_TAPS; t++) begin
      record_words[REC_DATA+t]     = data_q[t];
      record_words[REC_PILOT+t]    = pilot_q[t];
      record_words[REC_COMBINED+t] = comb_q[t];
    end
  end

  assign records.valid   = record_valid_q;
  assign records.data    = record_words;
  assign records.channel = channel_q;

endmodule
