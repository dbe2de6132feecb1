// ============================================================================
// pa_port_regs.sv : blanking and FIR tap registers of one port
// ============================================================================

// The host writes up to four taps per bus write, but the front end takes one
// tap a cycle. The taps are therefore held here, readable, and each written
// tap is marked dirty until a scan has forwarded it. A bank with dirty taps
// reports pending, and control keeps a job that names it from starting.
module pa_port_regs
  import pa_pkg::*;
#(
    parameter  bit BLANKING_EN = 1'b1,
    localparam int PORT_WORD_W = 5
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 write,
    input  logic               [PORT_WORD_W-1:0] write_word,
    input  logic               [           31:0] wdata,
    input  logic               [            3:0] strb,
    input  logic               [PORT_WORD_W-1:0] read_word,
    output logic               [           31:0] rdata,
    output logic               [  NUM_BANKS-1:0] taps_pending,
           pa_fecfg_if.control                   fecfg
);

  // --------------------------------------------------------------------------
  // Word positions
  // --------------------------------------------------------------------------
  localparam logic [PORT_WORD_W-1:0] WORD_BLANK_CFG = PORT_BLANK_CFG[6:2];
  localparam logic [PORT_WORD_W-1:0] WORD_BLANK_COUNT = PORT_BLANK_COUNT[6:2];
  localparam logic [PORT_WORD_W-1:0] WORD_NTAPS0 = PORT_BANK0_NTAPS[6:2];
  localparam logic [PORT_WORD_W-1:0] WORD_NTAPS1 = PORT_BANK1_NTAPS[6:2];

  localparam int TAP_SLOTS = NUM_BANKS * MAX_TAPS;
  localparam int SLOT_W = $clog2(TAP_SLOTS);

  // --------------------------------------------------------------------------
  // Blanking and tap counts
  // --------------------------------------------------------------------------
  pa_blank_cfg_t                                blank_cfg_q;
  logic          [NUM_BANKS-1:0][TAP_IDX_W-1:0] ntaps_q;

  if (BLANKING_EN) begin : g_blanking
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        blank_cfg_q <= '0;
      end else if (write && write_word == WORD_BLANK_CFG) begin
        if (strb[0]) blank_cfg_q.threshold <= wdata[4:0];
        if (strb[1]) blank_cfg_q.hold <= wdata[15:8];
        if (strb[3]) blank_cfg_q.enable <= wdata[31];
      end
    end
  end else begin : g_no_blanking
    assign blank_cfg_q = '0;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ntaps
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ntaps_q[b] <= '0;
      end else if (write && strb[0] && write_word == WORD_NTAPS0 + PORT_WORD_W'(b)) begin
        ntaps_q[b] <= wdata[TAP_IDX_W-1:0];
      end
    end
  end

  assign fecfg.blank_cfg = blank_cfg_q;
  assign fecfg.ntaps_m1  = ntaps_q;

  // --------------------------------------------------------------------------
  // Tap store
  // --------------------------------------------------------------------------
  // Slot {bank, tap}. The tap words fill the upper half of the port window,
  // bank 0 then bank 1, and word w of a bank holds taps 4w to 4w + 3.
  logic [TAP_SLOTS-1:0][TAP_W-1:0] taps_q;
  logic [TAP_SLOTS-1:0]            dirty_q;
  logic [TAP_SLOTS-1:0]            slot_written;
  logic [   SLOT_W-1:0]            scan_q;
  logic                            forward;

  logic                            tap_write_q;
  logic                            tap_bank_q;
  logic [TAP_IDX_W-1:0]            tap_index_q;
  logic [    TAP_W-1:0]            tap_value_q;

  always_comb begin
    for (int slot = 0; slot < TAP_SLOTS; slot++) begin
      slot_written[slot] = write && write_word[PORT_WORD_W-1] &&
                           write_word[PORT_WORD_W-2:0] == (PORT_WORD_W - 1)'(slot / 4) &&
                           strb[slot%4];
    end
  end

  // Reset marks every slot dirty, so the front end receives the reset
  // values before any job can start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taps_q  <= '0;
      dirty_q <= '1;
    end else begin
      for (int slot = 0; slot < TAP_SLOTS; slot++) begin
        if (slot_written[slot]) begin
          taps_q[slot] <= wdata[8*(slot%4)+:8];
        end
        if (slot_written[slot]) begin
          dirty_q[slot] <= 1'b1;
        end else if (forward && scan_q == SLOT_W'(slot)) begin
          dirty_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ---- Forwarding scan ----
  assign forward = dirty_q[scan_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_q      <= '0;
      tap_write_q <= 1'b0;
      tap_bank_q  <= 1'b0;
      tap_index_q <= '0;
      tap_value_q <= '0;
    end else begin
      if (|dirty_q) begin
        scan_q <= scan_q + SLOT_W'(1);
      end
      tap_write_q <= forward;
      if (forward) begin
        tap_bank_q  <= scan_q[SLOT_W-1];
        tap_index_q <= scan_q[TAP_IDX_W-1:0];
        tap_value_q <= taps_q[scan_q];
      end
    end
  end

  assign fecfg.tap_write = tap_write_q;
  assign fecfg.tap_bank  = tap_bank_q;
  assign fecfg.tap_index = tap_index_q;
  assign fecfg.tap_value = $signed(tap_value_q);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      taps_pending[b] = |dirty_q[b*MAX_TAPS+:MAX_TAPS] || (tap_write_q && tap_bank_q == b[0]);
    end
  end

  // --------------------------------------------------------------------------
  // Read back
  // --------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (read_word[PORT_WORD_W-1]) begin
      for (int b = 0; b < 4; b++) begin
        rdata[8*b+:8] = taps_q[{read_word[PORT_WORD_W-2:0], 2'(b)}];
      end
    end else begin
      case (read_word)
        WORD_BLANK_CFG: begin
          rdata[4:0]  = blank_cfg_q.threshold;
          rdata[15:8] = blank_cfg_q.hold;
          rdata[31]   = blank_cfg_q.enable;
        end
        WORD_BLANK_COUNT: rdata = BLANKING_EN ? fecfg.blank_count : '0;
        WORD_NTAPS0:      rdata[TAP_IDX_W-1:0] = ntaps_q[0];
        WORD_NTAPS1:      rdata[TAP_IDX_W-1:0] = ntaps_q[1];
        default:          rdata = '0;
      endcase
    end
  end

endmodule
