// ============================================================================
// pa_peak_window.sv : local-maximum test over the exclusion zone
// ============================================================================

module pa_peak_window
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass setup
    input logic       clear,
    input logic [3:0] excl,

    // Hypothesis stream
    input logic              shift,
    input logic              entry_valid,
    input logic [CELL_W-1:0] entry_value,
    input logic [ BIN_W-1:0] entry_bin,
    input logic [ HYP_W-1:0] entry_hyp,
    input logic              entry_final,

    // Peaks in hypothesis order
    output logic     peak_valid,
    output pa_peak_t peak,
    output logic     peak_final
);

  localparam int RADIUS = 15;
  localparam int SPAN = 2 * RADIUS + 1;
  localparam int CENTER = RADIUS;

  // --------------------------------------------------------------------------
  // Window registers
  // --------------------------------------------------------------------------
  // Position 0 holds the newest hypothesis, so the center at position 15 has
  // its right neighbours h + 15 .. h + 1 below it and its left ones above.
  logic [  SPAN-1:0] valid_q;
  logic [CELL_W-1:0] value_q   [SPAN];
  logic [ BIN_W-1:0] bin_q     [SPAN];
  logic [ HYP_W-1:0] hyp_q     [SPAN];
  logic              shifted_q;
  logic              final_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      shifted_q <= 1'b0;
      final_q   <= 1'b0;
    end else if (clear) begin
      valid_q   <= '0;
      shifted_q <= 1'b0;
      final_q   <= 1'b0;
    end else begin
      shifted_q <= shift;
      final_q   <= shift && entry_final;
      if (shift) begin
        valid_q <= {valid_q[SPAN-2:0], entry_valid};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      value_q[0] <= entry_value;
      bin_q[0]   <= entry_bin;
      hyp_q[0]   <= entry_hyp;
      for (int p = 1; p < SPAN; p++) begin
        value_q[p] <= value_q[p-1];
        bin_q[p]   <= bin_q[p-1];
        hyp_q[p]   <= hyp_q[p-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Neighbour comparisons
  // --------------------------------------------------------------------------
  // A left neighbour must be strictly smaller and a right one no larger, so
  // a tie goes to the lower hypothesis.
  logic [SPAN-1:0] neighbour_ok;

  always_comb begin
    for (int p = 0; p < SPAN; p++) begin
      int distance;
      distance = (p < CENTER) ? CENTER - p : p - CENTER;
      if (p == CENTER) begin
        neighbour_ok[p] = 1'b1;
      end else if (!valid_q[p] || (distance > int'(excl))) begin
        neighbour_ok[p] = 1'b1;
      end else if (p < CENTER) begin
        neighbour_ok[p] = (value_q[p] <= value_q[CENTER]);
      end else begin
        neighbour_ok[p] = (value_q[p] < value_q[CENTER]);
      end
    end
  end

  logic     [SPAN-1:0] ok_q;
  logic                center_valid_q;
  pa_peak_t            center_q;
  logic                center_final_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      center_valid_q <= 1'b0;
      center_final_q <= 1'b0;
    end else if (clear) begin
      center_valid_q <= 1'b0;
      center_final_q <= 1'b0;
    end else begin
      center_valid_q <= shifted_q && valid_q[CENTER];
      center_final_q <= final_q;
    end
  end

  always_ff @(posedge clk) begin
    if (shifted_q) begin
      ok_q           <= neighbour_ok;
      center_q.value <= value_q[CENTER];
      center_q.hyp   <= hyp_q[CENTER];
      center_q.bin   <= bin_q[CENTER];
    end
  end

  // --------------------------------------------------------------------------
  // Peak decision
  // --------------------------------------------------------------------------
  logic     peak_valid_q;
  pa_peak_t peak_q;
  logic     peak_final_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_valid_q <= 1'b0;
      peak_final_q <= 1'b0;
    end else if (clear) begin
      peak_valid_q <= 1'b0;
      peak_final_q <= 1'b0;
    end else begin
      peak_valid_q <= center_valid_q && (&ok_q);
      peak_final_q <= center_final_q;
    end
  end

  always_ff @(posedge clk) begin
    if (center_valid_q) begin
      peak_q <= center_q;
    end
  end

  assign peak_valid = peak_valid_q;
  assign peak       = peak_q;
  assign peak_final = peak_final_q;

endmodule
