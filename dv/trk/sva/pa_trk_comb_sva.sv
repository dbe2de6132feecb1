// ============================================================================
// pa_trk_comb_sva.sv : dump takes and record pacing checks
// ============================================================================

module pa_trk_comb_sva
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dumps
    input logic         [NUM_LANES-1:0] dump_valid,
    input pa_trk_dump_t [NUM_LANES-1:0] dump_data,
    input logic         [NUM_LANES-1:0] dump_take,

    // Records
    input logic                 record_valid,
    input logic [CHANNEL_W-1:0] record_channel
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int TAKE_BOUND = 48;
  localparam int RECORD_SPACING = 4;
  localparam int TAKE_TO_RECORD = 2;
  localparam int WAIT_W = 8;

  // --------------------------------------------------------------------------
  // Takes
  // --------------------------------------------------------------------------
  // The lanes reset from a flop of rst_n, one cycle after the combiner
  logic lanes_rst_n;
  logic lanes_settled;
  logic lanes_running;

  always_ff @(posedge clk) begin
    lanes_rst_n   <= rst_n;
    lanes_settled <= lanes_rst_n;
  end

  assign lanes_running = rst_n && lanes_rst_n && lanes_settled;

  // Cycles since reset, so that no check looks back into reset
  logic [1:0] since_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  a_one_take :
  assert property ($onehot0(dump_take))
  else $error("more than one dump taken in a cycle");

  a_take_spacing :
  assert property (|dump_take |=> !(|dump_take) [* RECORD_SPACING - 1])
  else $error("dumps taken less than %0d cycles apart", RECORD_SPACING);

  logic [NUM_LANES-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (dump_valid[l] && !dump_take[l]) begin
          wait_q[l] <= wait_q[l] + 1'b1;
        end else begin
          wait_q[l] <= '0;
        end
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_take_valid :
    assert property (dump_take[l] |-> dump_valid[l])
    else $error("lane %0d taken without a dump", l);

    a_take_bound :
    assert property (dump_valid[l] |-> wait_q[l] < WAIT_W'(TAKE_BOUND))
    else $error("lane %0d dump not taken within %0d cycles", l, TAKE_BOUND);

    // Lane contract: a dump holds until its take. A dump that is up when a
    // reset starts is cleared untaken, so the check holds off until the
    // lanes' own reset has ended and one cycle more, as in the lane checker.
    a_dump_held :
    assert property (disable iff (!lanes_running)
        dump_valid[l] && !dump_take[l] |=> dump_valid[l] && $stable(dump_data[l]))
    else $error("lane %0d dump changed before its take", l);
  end

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  logic [CHANNEL_W-1:0] taken_channel;

  always_comb begin
    taken_channel = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (dump_take[l]) begin
        taken_channel = dump_data[l].channel;
      end
    end
  end

  a_record_per_take :
  assert property (since_reset_q >= TAKE_TO_RECORD |-> record_valid == $past(
      |dump_take, TAKE_TO_RECORD
  ))
  else $error("record not %0d cycles after a take", TAKE_TO_RECORD);

  a_record_channel :
  assert property (since_reset_q >= TAKE_TO_RECORD && record_valid |-> record_channel == $past(
      taken_channel, TAKE_TO_RECORD
  ))
  else $error("record channel differs from the dump taken");

  a_record_spacing :
  assert property (record_valid |=> !record_valid [* RECORD_SPACING - 1])
  else $error("records less than %0d cycles apart", RECORD_SPACING);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // A data sum that rounds to -32,768 or below, which the combiner clamps
  // before it rotates
  function automatic logic below_full_scale(input logic signed [ACC_W-1:0] value,
                                            input logic [SHIFT_W-1:0] shift);
    longint rounded;
    rounded = longint'(value);
    if (shift != '0) rounded = (rounded + (longint'(1) << (shift - 1))) >>> shift;
    return rounded <= -longint'(OUT_MAX) - 1;
  endfunction

  // Lanes whose dump has the given rotation
  function automatic logic [NUM_LANES-1:0] rotation_is(input logic [ROT_W-1:0] rotation);
    logic [NUM_LANES-1:0] match;
    for (int l = 0; l < NUM_LANES; l++) match[l] = dump_data[l].rotation == rotation;
    return match;
  endfunction

  logic [NUM_LANES-1:0] negative_take;
  logic [NUM_LANES-1:0] saturated_take;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic low;
      low = 1'b0;
      for (int t = 0; t < NUM_TAPS; t++) begin
        low |= below_full_scale(dump_data[l].sums[t].i, dump_data[l].shift);
        low |= below_full_scale(dump_data[l].sums[t].q, dump_data[l].shift);
      end
      negative_take[l]  = dump_take[l] && dump_data[l].data_en && low;
      saturated_take[l] = dump_take[l] && dump_data[l].acc_sat;
    end
  end

  c_negative_rotation_0 :
  cover property (|(negative_take & rotation_is(2'd0)));
  c_negative_rotation_90 :
  cover property (|(negative_take & rotation_is(2'd1)));
  c_negative_rotation_180 :
  cover property (|(negative_take & rotation_is(2'd2)));
  c_negative_rotation_270 :
  cover property (|(negative_take & rotation_is(2'd3)));

  c_accumulator_saturated :
  cover property (|saturated_take);

endmodule

bind pa_trk_comb pa_trk_comb_sva u_comb_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .dump_valid    (dump_valid),
    .dump_data     (dump_data),
    .dump_take     (dump_take),
    .record_valid  (records.valid),
    .record_channel(records.channel)
);
