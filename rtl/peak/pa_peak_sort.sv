// ============================================================================
// pa_peak_sort.sv : four largest peaks by insertion
// ============================================================================

module pa_peak_sort
  import pa_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     insert,
    input  pa_peak_t                 candidate,
    output pa_peak_t [NUM_PEAKS-1:0] peaks,
    output logic     [          2:0] npeaks
);

  // --------------------------------------------------------------------------
  // Sorted slots
  // --------------------------------------------------------------------------
  // Slot 0 holds the largest value. Candidates come in hypothesis order, so a
  // candidate goes below every slot of equal value and ties keep the lower h.
  logic     [NUM_PEAKS-1:0] slot_valid_q;
  pa_peak_t [NUM_PEAKS-1:0] slot_q;
  logic     [NUM_PEAKS-1:0] beats;
  logic     [NUM_PEAKS-1:0] below;
  logic     [NUM_PEAKS-1:0] moved_valid;
  pa_peak_t [NUM_PEAKS-1:0] moved;

  always_comb begin
    moved_valid[0] = 1'b0;
    moved[0]       = '0;
    for (int s = 1; s < NUM_PEAKS; s++) begin
      moved_valid[s] = slot_valid_q[s-1];
      moved[s]       = slot_q[s-1];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_PEAKS; s++) begin
      beats[s] = !slot_valid_q[s] || (candidate.value > slot_q[s].value);
    end
    for (int s = 0; s < NUM_PEAKS; s++) begin
      below[s] = |(beats & NUM_PEAKS'(unsigned'((1 << s) - 1)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_q       <= '0;
    end else if (clear) begin
      slot_valid_q <= '0;
      slot_q       <= '0;
    end else if (insert) begin
      for (int s = 0; s < NUM_PEAKS; s++) begin
        if (below[s]) begin
          slot_valid_q[s] <= moved_valid[s];
          slot_q[s]       <= moved[s];
        end else if (beats[s]) begin
          slot_valid_q[s] <= 1'b1;
          slot_q[s]       <= candidate;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Count
  // --------------------------------------------------------------------------
  always_comb begin
    npeaks = '0;
    for (int s = 0; s < NUM_PEAKS; s++) begin
      npeaks = npeaks + 3'(slot_valid_q[s]);
    end
  end

  assign peaks = slot_q;

endmodule
