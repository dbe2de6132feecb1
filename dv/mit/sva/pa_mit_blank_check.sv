// ============================================================================
// pa_mit_blank_check.sv : checker of the blank rule and the delay line
// ============================================================================

module pa_mit_blank_check
  import pa_mit_pkg::*;
#(
    localparam int LAST  = 7,
    localparam int DEPTH = DELAY_DEPTH
) (
    input logic clk,
    input logic rst_n,

    pa_mit_stream_if.sink   in_stream,
    pa_mit_stream_if.source out_stream,
    pa_mit_blank_if.unit    unit,

    input logic [    LAST:1] valid_pipe,
    input logic [    LAST:1] empty_pipe,
    input logic              flag_valid,
    input logic              over,
    input logic              out_enable,
    input logic [ PRE_W-1:0] out_pre,
    input logic [HOLD_W-1:0] out_hold,
    input logic              restart_out,

    input logic                    restart_in,
    input logic                    in_enable,
    input logic                    in_blank_on,
    input logic                    in_adaptive,
    input logic [       ENV_W-1:0] in_threshold,
    input logic [    FACTOR_W-1:0] in_factor,
    input logic [MEAN_SHIFT_W-1:0] in_mean_shift,
    input logic [      HOLD_W-1:0] in_hold,
    input logic [       RUN_W-1:0] in_run_limit
);

  // --------------------------------------------------------------------------
  // Strobes and delay
  // --------------------------------------------------------------------------
  property strobe_spacing;
    @(posedge clk) disable iff (!rst_n) in_stream.valid |=> !in_stream.valid [* (STROBE_SPACING - 1)];
  endproperty

  property output_follows_input;
    @(posedge clk) disable iff (!rst_n) in_stream.valid |-> ##BLANK_LATENCY out_stream.valid;
  endproperty

  // Input strobes are kept in flops cleared by reset, because a reset drops
  // the samples inside the unit and a $past would still see them.
  logic [BLANK_LATENCY-1:0] in_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= {in_valid_q[BLANK_LATENCY-2:0], in_stream.valid};
    end
  end

  property output_has_input;
    @(posedge clk) disable iff (!rst_n) out_stream.valid |-> in_valid_q[BLANK_LATENCY-1];
  endproperty

  assert property (strobe_spacing);
  assert property (output_follows_input);
  assert property (output_has_input);

  // --------------------------------------------------------------------------
  // Immediate load at the input side
  // --------------------------------------------------------------------------
  // The first sample to arrive after a load strobe restarts the input side
  // with the settings of that strobe, even when a new strobe comes with it.
  // A sample that carries an apply mark takes the mark's settings instead.
  logic              load_seen;
  logic              load_enable;
  logic              load_taken;
  logic              settings_due;
  logic              due_enable;
  logic              settings_match;
  pa_mit_blank_cfg_t load_cfg;
  pa_mit_blank_cfg_t due_cfg;

  assign load_taken = load_seen && in_stream.valid && !in_stream.apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_seen    <= 1'b0;
      settings_due <= 1'b0;
    end else begin
      if (unit.load) begin
        load_seen <= 1'b1;
      end else if (in_stream.valid) begin
        load_seen <= 1'b0;
      end
      settings_due <= load_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.load) begin
      load_cfg    <= unit.cfg;
      load_enable <= unit.port_enable;
    end
    if (load_taken) begin
      due_cfg    <= load_cfg;
      due_enable <= load_enable;
    end
  end

  assign settings_match = in_enable == due_enable && in_blank_on == due_cfg.enable
                       && in_adaptive == due_cfg.adaptive && in_threshold == due_cfg.threshold
                       && in_factor == due_cfg.factor && in_mean_shift == due_cfg.mean_shift
                       && in_hold == due_cfg.hold && in_run_limit == due_cfg.run_limit;

  property waiting_load_restarts;
    @(posedge clk) disable iff (!rst_n) load_seen && in_stream.valid |-> restart_in;
  endproperty

  property waiting_load_settings;
    @(posedge clk) disable iff (!rst_n) settings_due |-> settings_match;
  endproperty

  assert property (waiting_load_restarts);
  assert property (waiting_load_settings);

  // --------------------------------------------------------------------------
  // Shadow of the blank rule
  // --------------------------------------------------------------------------
  // The flags are kept by sample number, and the hold part is taken from the
  // number of the last over sample that left, with no saturation.
  logic [DEPTH-1:0] shadow;
  logic [     31:0] leaving;
  logic [     31:0] last_over;
  logic             have_last;
  logic             live;
  logic             pre_hit;
  logic             hold_hit;
  logic             expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else if (flag_valid) begin
      shadow <= {shadow[DEPTH-2:0], over};
    end
  end

  assign live     = valid_pipe[LAST] && !empty_pipe[LAST] && !unit.load;
  assign pre_hit  = (shadow >> (DELAY_SAMPLES - int'(out_pre))) != '0;
  assign hold_hit = have_last && (leaving - last_over <= 32'(out_hold));
  assign expected = live && out_enable && (pre_hit || hold_hit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaving   <= '0;
      last_over <= '0;
      have_last <= 1'b0;
    end else begin
      if (valid_pipe[LAST]) begin
        leaving <= leaving + 1'b1;
      end
      if (restart_out) begin
        have_last <= 1'b0;
      end else if (live && shadow[DEPTH-1]) begin
        last_over <= leaving;
        have_last <= 1'b1;
      end
    end
  end

  property blank_rule;
    @(posedge clk) disable iff (!rst_n) live |=> out_stream.blank == $past(
        expected
    );
  endproperty

  assert property (blank_rule);

  // --------------------------------------------------------------------------
  // Output values
  // --------------------------------------------------------------------------
  property empty_is_blank;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid && out_stream.empty |-> out_stream.blank && !out_stream.apply;
  endproperty

  property blank_is_zero;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid && out_stream.blank |-> out_stream.i == '0 && out_stream.q == '0;
  endproperty

  property quiet_between_strobes;
    @(posedge clk) disable iff (!rst_n)
      !out_stream.valid |-> out_stream.i == '0 && out_stream.q == '0 && !out_stream.blank
                            && !out_stream.empty && !out_stream.apply && !out_stream.window;
  endproperty

  assert property (empty_is_blank);
  assert property (blank_is_zero);
  assert property (quiet_between_strobes);

endmodule
