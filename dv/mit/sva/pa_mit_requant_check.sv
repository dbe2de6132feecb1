// ============================================================================
// pa_mit_requant_check.sv : checker of the output range and the gain
// ============================================================================

module pa_mit_requant_check
  import pa_mit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    pa_mit_stream_if.sink   in_stream,
    pa_mit_stream_if.source out_stream,
    pa_mit_requant_if.unit  unit
);

  // --------------------------------------------------------------------------
  // Strobes and delay
  // --------------------------------------------------------------------------
  property output_follows_input;
    @(posedge clk) disable iff (!rst_n) in_stream.valid |-> ##REQUANT_LATENCY out_stream.valid;
  endproperty

  // Input strobes are kept in flops cleared by reset, because a reset drops
  // the samples inside the unit and a $past would still see them.
  logic [REQUANT_LATENCY-1:0] in_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= {in_valid_q[REQUANT_LATENCY-2:0], in_stream.valid};
    end
  end

  property output_has_input;
    @(posedge clk) disable iff (!rst_n) out_stream.valid |-> in_valid_q[REQUANT_LATENCY-1];
  endproperty

  assert property (output_follows_input);
  assert property (output_has_input);

  // --------------------------------------------------------------------------
  // Output range
  // --------------------------------------------------------------------------
  // A 4-bit code leaves -7 to +7 only as -8.
  localparam logic [OUT_W-1:0] MOST_NEGATIVE = {1'b1, (OUT_W - 1)'(0)};

  property symmetric_range;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid |-> out_stream.i != MOST_NEGATIVE && out_stream.q != MOST_NEGATIVE;
  endproperty

  property blank_is_zero;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid && out_stream.blank |-> out_stream.i == '0 && out_stream.q == '0;
  endproperty

  property empty_is_blank;
    @(posedge clk) disable iff (!rst_n)
      out_stream.valid && out_stream.empty |-> out_stream.blank && !out_stream.apply;
  endproperty

  property blanked_input_is_zero;
    @(posedge clk) disable iff (!rst_n)
      in_stream.valid && in_stream.blank |-> ##REQUANT_LATENCY out_stream.i == '0 && out_stream.q == '0;
  endproperty

  property quiet_between_strobes;
    @(posedge clk) disable iff (!rst_n)
      !out_stream.valid |-> out_stream.i == '0 && out_stream.q == '0 && !out_stream.blank
                            && !out_stream.empty && !out_stream.apply && !out_stream.window;
  endproperty

  assert property (symmetric_range);
  assert property (blank_is_zero);
  assert property (empty_is_blank);
  assert property (blanked_input_is_zero);
  assert property (quiet_between_strobes);

  // --------------------------------------------------------------------------
  // Gain
  // --------------------------------------------------------------------------
  property gain_in_range;
    @(posedge clk) disable iff (!rst_n)
      unit.gain >= GAIN_W'(GAIN_MIN) && unit.gain <= GAIN_W'(GAIN_MAX);
  endproperty

  assert property (gain_in_range);

endmodule
