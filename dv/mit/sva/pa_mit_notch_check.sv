// ============================================================================
// pa_mit_notch_check.sv : checker of the notch stage bound and timing
// ============================================================================

module pa_mit_notch_check
  import pa_mit_pkg::*;
#(
    localparam int FIRST = 3,
    localparam int LAST  = 7
) (
    input logic clk,
    input logic rst_n,

    pa_mit_stream_if.sink   in_stream,
    pa_mit_stream_if.source out_stream,
    pa_mit_notch_if.unit    unit,

    input logic signed        [  ZH_W-1:0] z_re,
    input logic signed        [  ZH_W-1:0] z_im,
    input logic signed        [   F_W-1:0] state_re,
    input logic signed        [   F_W-1:0] state_im,
    input logic               [LAST:FIRST] valid_at,
    input logic               [LAST:FIRST] taken_at,
    input logic               [LAST:FIRST] active_at,
    input logic                            go_square,
    input logic                            load_settings,
    input pa_mit_notch_mode_e              mode_force,
    input logic                            freeze_force,
    input logic               [POLE_W-1:0] pole_force,
    input logic               [STEP_W-1:0] step_force,
    input logic               [LOCK_W-1:0] lock_on_force,
    input logic               [LOCK_W-1:0] lock_off_force,
    input logic                            enable_force
);

  localparam int SQUARE_W = 2 * ZH_W + 2;
  localparam int STATE_SQUARE_W = 2 * F_W + 2;
  localparam int LOAD_TO_Z = 4;

  // abs(z)^2 with 32 fraction bits, and its bound 1 - 2^-16
  localparam logic [SQUARE_W-1:0] Z_BOUND = SQUARE_W'((64'd1 << (2 * Z_FRAC)) - (64'd1 << Z_FRAC));

  // abs(f) never exceeds 2^7 (abs(X) + 2) with abs(X) up to 32,767 sqrt(2)
  localparam longint STATE_LIMIT = (longint'(1) << MAX_POLE) * 46343;
  localparam logic [STATE_SQUARE_W-1:0] STATE_BOUND = STATE_SQUARE_W'(STATE_LIMIT * STATE_LIMIT);

  logic [      SQUARE_W-1:0] z_square;
  logic [STATE_SQUARE_W-1:0] state_square;

  assign z_square = $unsigned(
      SQUARE_W'(z_re) * SQUARE_W'(z_re) + SQUARE_W'(z_im) * SQUARE_W'(z_im)
  );
  assign state_square = $unsigned(
      STATE_SQUARE_W'(state_re) * STATE_SQUARE_W'(state_re)
                                  + STATE_SQUARE_W'(state_im) * STATE_SQUARE_W'(state_im)
  );

  // --------------------------------------------------------------------------
  // Strobes and delay
  // --------------------------------------------------------------------------
  property strobe_spacing;
    @(posedge clk) disable iff (!rst_n) in_stream.valid |=> !in_stream.valid [* (STROBE_SPACING - 1)];
  endproperty

  property output_follows_input;
    @(posedge clk) disable iff (!rst_n) in_stream.valid |-> ##NOTCH_LATENCY out_stream.valid;
  endproperty

  // Input strobes, window marks and loads are kept in flops cleared by
  // reset, because a reset drops the samples and the load inside the stage
  // and a $past would still see them.
  logic [NOTCH_LATENCY-1:0] in_valid_q;
  logic [NOTCH_LATENCY-1:0] in_window_q;
  logic [    LOAD_TO_Z-1:0] load_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q  <= '0;
      in_window_q <= '0;
      load_q      <= '0;
    end else begin
      in_valid_q  <= {in_valid_q[NOTCH_LATENCY-2:0], in_stream.valid};
      in_window_q <= {in_window_q[NOTCH_LATENCY-2:0], in_stream.window};
      load_q      <= {load_q[LOAD_TO_Z-2:0], unit.load};
    end
  end

  property output_has_input;
    @(posedge clk) disable iff (!rst_n) out_stream.valid |-> in_valid_q[NOTCH_LATENCY-1];
  endproperty

  property window_mark_kept;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid |-> out_stream.window == in_window_q[NOTCH_LATENCY-1];
  endproperty

  property empty_output_zero;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid && out_stream.empty |-> out_stream.i == 0 && out_stream.q == 0 && out_stream.blank;
  endproperty

  property blank_output_zero;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid && out_stream.blank |-> out_stream.i == 0 && out_stream.q == 0;
  endproperty

  assert property (strobe_spacing);
  assert property (output_follows_input);
  assert property (output_has_input);
  assert property (window_mark_kept);
  assert property (empty_output_zero);
  assert property (blank_output_zero);

  // --------------------------------------------------------------------------
  // Bounds
  // --------------------------------------------------------------------------
  property z_within_bound;
    @(posedge clk) disable iff (!rst_n) z_square <= Z_BOUND;
  endproperty

  property state_within_bound;
    @(posedge clk) disable iff (!rst_n) state_square <= STATE_BOUND;
  endproperty

  assert property (z_within_bound);
  assert property (state_within_bound);

  cover property (@(posedge clk) disable iff (!rst_n) z_square > Z_BOUND - (SQUARE_W'(1) << Z_FRAC));

  // --------------------------------------------------------------------------
  // Settings and updates
  // --------------------------------------------------------------------------
  // The settings in force change only as a marked sample is taken or at a
  // load, and z changes only at the end of a frame or of a load's path.
  // A synchronous reset changes the settings and z in the first cycle after
  // it, so that cycle is left out.
  property settings_at_mark;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$stable(
        {
          mode_force,
          freeze_force,
          pole_force,
          step_force,
          lock_on_force,
          lock_off_force,
          enable_force
        }
    ) |-> $past(
        load_settings
    );
  endproperty

  property z_at_frame_end;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$stable(
        {z_re, z_im}
    ) |-> $past(
        valid_at[LAST]
    ) || load_q[LOAD_TO_Z-1];
  endproperty

  property lock_change_strobe;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> unit.lock_changed == (unit.locked != $past(
        unit.locked
    ));
  endproperty

  assert property (settings_at_mark);
  assert property (z_at_frame_end);
  assert property (lock_change_strobe);

  // --------------------------------------------------------------------------
  // Shared multipliers
  // --------------------------------------------------------------------------
  // The prediction (u + 3, u + 4), the squares and the gradient (u + 6) of
  // live frames never claim the multipliers in the same cycle.
  property multipliers_free;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {valid_at[FIRST], valid_at[FIRST+1], valid_at[FIRST+3]}
    );
  endproperty

  property squares_alone;
    @(posedge clk) disable iff (!rst_n)
      go_square |-> !taken_at[FIRST] && !taken_at[FIRST+1] && !active_at[FIRST+3];
  endproperty

  assert property (multipliers_free);
  assert property (squares_alone);

endmodule
