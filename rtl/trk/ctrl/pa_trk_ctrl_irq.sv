// ============================================================================
// pa_trk_ctrl_irq.sv : interrupt sources, enables and error code
// ============================================================================

module pa_trk_ctrl_irq
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic        threshold_write,
    input logic        enable_write,
    input logic        status_write,
    input logic [31:0] wdata,

    // Sources
    input logic          [REC_COUNT_W-1:0] record_count,
    input logic                            overflow,
    input logic                            missed,
    input logic                            rate_error,
    input logic                            refusal,
    input pa_trk_error_e                   refusal_code,

    // Register values
    output logic          [REC_COUNT_W-1:0] threshold,
    output logic          [IRQ_SOURCES-1:0] enable,
    output logic          [IRQ_SOURCES-1:0] status,
    output pa_trk_error_e                   error,
    output logic                            irq
);

  // --------------------------------------------------------------------------
  // Sticky sources
  // --------------------------------------------------------------------------
  logic [IRQ_SOURCES-1:0] raise;
  logic [IRQ_SOURCES-1:0] sticky_q;

  always_comb begin
    raise               = '0;
    raise[IRQ_OVERFLOW] = overflow;
    raise[IRQ_MISSED]   = missed;
    raise[IRQ_RATE]     = rate_error;
    raise[IRQ_ERROR]    = refusal;
  end

  // A source raised in the cycle of its clearing write stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else begin
      for (int s = 0; s < IRQ_SOURCES; s++) begin
        if (s == IRQ_RECORDS) begin
          sticky_q[s] <= 1'b0;
        end else if (raise[s]) begin
          sticky_q[s] <= 1'b1;
        end else if (status_write && wdata[s]) begin
          sticky_q[s] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Threshold, enables and error code
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold <= '0;
      enable    <= '0;
      error     <= ERR_NONE;
    end else begin
      if (threshold_write) begin
        threshold <= wdata[REC_COUNT_W-1:0];
      end
      if (enable_write) begin
        enable <= wdata[IRQ_SOURCES-1:0];
      end
      if (refusal) begin
        error <= refusal_code;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status and interrupt
  // --------------------------------------------------------------------------
  always_comb begin
    status              = sticky_q;
    status[IRQ_RECORDS] = record_count != '0 && record_count >= threshold;
  end

  assign irq = |(status & enable);

endmodule
