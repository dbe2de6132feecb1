// ============================================================================
// pa_mit_ctrl_window.sv : window sequence number and window event
// ============================================================================

module pa_mit_ctrl_window
  import pa_mit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic accept,
    input logic window_end,

    output logic [SEQ_W-1:0] sequence_number,
    output logic             window_done
);

  // --------------------------------------------------------------------------
  // Marked sample in the chains
  // --------------------------------------------------------------------------
  // The sequence number is odd from the accept cycle of the marked strobe
  // plus one. Its output leaves OUTPUT_DELAY cycles after the strobe
  // DELAY_SAMPLES later, and the number steps to even in that cycle. Window
  // ends are at least 2^MIN_WINDOW strobes apart, so one mark is in flight
  // at a time.
  localparam int STROBES_W = $clog2(DELAY_SAMPLES + 1);
  localparam int TIMER_W = $clog2(OUTPUT_DELAY + 1);
  localparam logic [STROBES_W-1:0] LAST_STROBE = STROBES_W'(DELAY_SAMPLES - 1);

  logic [    SEQ_W-1:0] sequence_q;
  logic [STROBES_W-1:0] strobes_q;
  logic                 counting;
  logic [  TIMER_W-1:0] timer_q;

  assign counting    = sequence_q[0] && timer_q == '0;
  assign window_done = timer_q == TIMER_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequence_q <= '0;
      strobes_q  <= '0;
      timer_q    <= '0;
    end else begin
      if (window_end || window_done) begin
        sequence_q <= sequence_q + 1'b1;
      end

      if (window_end) begin
        strobes_q <= '0;
      end else if (counting && accept) begin
        strobes_q <= strobes_q + 1'b1;
      end

      if (counting && accept && strobes_q == LAST_STROBE) begin
        timer_q <= TIMER_W'(OUTPUT_DELAY - 1);
      end else if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

  assign sequence_number = sequence_q;

endmodule
