// ============================================================================
// pa_mit_ctrl_irq.sv : sticky events, enables and interrupt
// ============================================================================

module pa_mit_ctrl_irq
  import pa_mit_pkg::*;
  import pa_mit_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic             enable_write,
    input logic             status_write,
    input logic [IRQ_W-1:0] wdata,

    // Events
    input logic                 window_done,
    input logic                 rate_error,
    input logic [NUM_PORTS-1:0] lock_changed,
    input logic [NUM_PORTS-1:0] blank_high,
    input logic [NUM_PORTS-1:0] run_ended,
    input logic [NUM_PORTS-1:0] clip_high,

    output logic [IRQ_W-1:0] status,
    output logic [IRQ_W-1:0] enable,
    output logic             irq
);

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  logic [IRQ_W-1:0] raise;

  always_comb begin
    raise             = '0;
    raise[IRQ_WINDOW] = window_done;
    raise[IRQ_RATE]   = rate_error;
    for (int p = 0; p < NUM_PORTS; p++) begin
      raise[PORT_EVENT_BASE+PORT_EVENTS*p+EVENT_LOCK]       = lock_changed[p];
      raise[PORT_EVENT_BASE+PORT_EVENTS*p+EVENT_BLANK_HIGH] = blank_high[p];
      raise[PORT_EVENT_BASE+PORT_EVENTS*p+EVENT_BLANK_LONG] = run_ended[p];
      raise[PORT_EVENT_BASE+PORT_EVENTS*p+EVENT_CLIP_HIGH]  = clip_high[p];
    end
  end

  // --------------------------------------------------------------------------
  // Sticky status and enables
  // --------------------------------------------------------------------------
  // An event in the cycle of the write that clears it wins. Bits 3:2 have no
  // event and stay clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
    end else begin
      status <= raise | (status & ~(status_write ? wdata : '0));
      if (enable_write) begin
        enable <= wdata & ~IRQ_UNUSED;
      end
    end
  end

  // Gated with the reset, so irq is low from the first reset cycle
  assign irq = rst_n && |(status & enable);

endmodule
