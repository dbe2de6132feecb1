// ============================================================================
// pa_mit_ctrl_input.sv : rate check, sample counter and input register
// ============================================================================

module pa_mit_ctrl_input
  import pa_mit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC pins
    input logic                            adc_valid,
    input logic [NUM_PORTS-1:0][ADC_W-1:0] adc_i,
    input logic [NUM_PORTS-1:0][ADC_W-1:0] adc_q,

    // Window size and marks
    input logic [WINDOW_SHIFT_W-1:0] window_size,
    input logic [     NUM_PORTS-1:0] apply_armed,
    input logic [     NUM_PORTS-1:0] immediate,

    output logic               accept,
    output logic               rate_error,
    output logic               window_end,
    output logic [COUNT_W-1:0] count,

    pa_mit_stream_if.source adc_stream[NUM_PORTS]
);

  // --------------------------------------------------------------------------
  // Rate check
  // --------------------------------------------------------------------------
  // gap_q counts the cycles since the last accepted strobe, less one, and
  // stops at STROBE_SPACING - 1. It resets there, so the first strobe after
  // reset is accepted.
  localparam int GAP_W = $clog2(STROBE_SPACING);
  localparam logic [GAP_W-1:0] GAP_OPEN = GAP_W'(STROBE_SPACING - 1);

  logic [GAP_W-1:0] gap_q;

  assign accept     = rst_n && adc_valid && gap_q == GAP_OPEN;
  assign rate_error = rst_n && adc_valid && gap_q != GAP_OPEN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= GAP_OPEN;
    end else if (accept) begin
      gap_q <= '0;
    end else if (gap_q != GAP_OPEN) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Sample counter and window ends
  // --------------------------------------------------------------------------
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] window_mask;

  assign window_mask = ~({COUNT_W{1'b1}} << window_size);
  assign window_end  = accept && (count_q & window_mask) == window_mask;
  assign count       = count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (accept) begin
      count_q <= count_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  // A strobe accepted in the cycle of an immediate apply comes before the
  // apply's first sample, so it loses any apply mark. The blanker empties it
  // as it takes the load.
  logic [NUM_PORTS-1:0] valid_q;
  logic [NUM_PORTS-1:0] apply_q;
  logic [NUM_PORTS-1:0] window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      apply_q  <= '0;
      window_q <= '0;
    end else begin
      valid_q  <= {NUM_PORTS{accept}};
      apply_q  <= {NUM_PORTS{accept}} & apply_armed & ~immediate;
      window_q <= {NUM_PORTS{window_end}};
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic signed [ADC_W-1:0] i_q;
    logic signed [ADC_W-1:0] q_q;

    always_ff @(posedge clk) begin
      i_q <= $signed(adc_i[p]);
      q_q <= $signed(adc_q[p]);
    end

    assign adc_stream[p].valid  = valid_q[p];
    assign adc_stream[p].i      = i_q;
    assign adc_stream[p].q      = q_q;
    assign adc_stream[p].blank  = 1'b0;
    assign adc_stream[p].empty  = 1'b0;
    assign adc_stream[p].apply  = apply_q[p];
    assign adc_stream[p].window = window_q[p];
  end

endmodule
