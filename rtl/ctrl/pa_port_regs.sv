// ============================================================================
// pa_port_regs.sv : blanking and FIR tap registers of one port
// ============================================================================

// The tap flops drive the front end directly. Control refuses a write to a
// bank that a queued or busy job names, so a bank in use never changes.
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
           pa_fecfg_if.control                   fecfg
);

  // --------------------------------------------------------------------------
  // Word positions
  // --------------------------------------------------------------------------
  localparam logic [PORT_WORD_W-1:0] WORD_BLANK_CFG = PORT_BLANK_CFG[6:2];
  localparam logic [PORT_WORD_W-1:0] WORD_BLANK_COUNT = PORT_BLANK_COUNT[6:2];
  localparam logic [PORT_WORD_W-1:0] WORD_NTAPS0 = PORT_BANK0_NTAPS[6:2];
  localparam logic [PORT_WORD_W-1:0] WORD_NTAPS1 = PORT_BANK1_NTAPS[6:2];

  localparam int BANK_WORDS = MAX_TAPS / 4;
  localparam int BANK_WORD_W = $clog2(BANK_WORDS);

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
  // Tap banks
  // --------------------------------------------------------------------------
  // The tap words fill the upper half of the port window, bank 0 then bank 1,
  // and word w of a bank holds taps 4w to 4w + 3.
  logic [  NUM_BANKS-1:0][MAX_TAPS-1:0][TAP_W-1:0] taps_q;
  logic                                            write_bank;
  logic [BANK_WORD_W-1:0]                          write_bank_word;

  assign write_bank      = write_word[PORT_WORD_W-2];
  assign write_bank_word = write_word[BANK_WORD_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taps_q <= '0;
    end else if (write && write_word[PORT_WORD_W-1]) begin
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) begin
          taps_q[write_bank][{write_bank_word, 2'(b)}] <= wdata[8*b+:8];
        end
      end
    end
  end

  assign fecfg.taps = taps_q;

  // --------------------------------------------------------------------------
  // Read back
  // --------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (read_word[PORT_WORD_W-1]) begin
      for (int b = 0; b < 4; b++) begin
        rdata[8*b+:8] = taps_q[read_word[PORT_WORD_W-2]][{read_word[BANK_WORD_W-1:0], 2'(b)}];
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
