// ============================================================================
// pa_code_gen.sv : replica generator with cached code words
// ============================================================================

module pa_code_gen
  import pa_pkg::*;
#(
    parameter bit BOC_DIRECT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Control
    input  logic       restart,
    input  pa_precfg_t cfg,
    input  logic       stop,
    input  logic       step,
    output logic       ready,
    output logic       replica_bit,
    output logic       buffer,

    // Word fetch
    output logic                   fetch_request,
    output logic [CODE_ADDR_W-1:0] fetch_addr,
    input  logic                   fetch_grant,
    input  logic [           31:0] fetch_data
);

  localparam int CHIP_BIT_W = 5;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic                   running_q;
  logic                   buffer_q;
  logic [     CHIP_W-1:0] len_m1_q;
  logic [CODE_ADDR_W-1:0] last_word_q;
  logic                   six_spc_q;
  logic                   boc_q;
  logic [MAX_SEC_LEN-1:0] sec_code_q;
  logic [            4:0] sec_len_m1_q;

  logic [  SUBCHIP_W-1:0] sample_q;
  logic [     CHIP_W-1:0] chip_q;
  logic [  SEC_IDX_W-1:0] sec_q;

  logic [           31:0] word_q;
  logic                   word_valid_q;
  logic [CODE_ADDR_W-1:0] word_addr_q;
  logic [           31:0] next_q;
  logic                   next_valid_q;
  logic [CODE_ADDR_W-1:0] next_addr_q;
  logic                   pending_q;

  // --------------------------------------------------------------------------
  // Start position
  // --------------------------------------------------------------------------
  logic [     CHIP_W-1:0] cfg_len_m1;
  logic [CODE_ADDR_W-1:0] cfg_last_word;
  logic [CODE_ADDR_W-1:0] cfg_word;
  logic [CODE_ADDR_W-1:0] cfg_next_word;
  logic                   cfg_six_spc;
  logic                   cfg_boc;

  assign cfg_len_m1    = cfg.code_len - CHIP_W'(1);
  assign cfg_last_word = cfg_len_m1[CHIP_W-1:CHIP_BIT_W];
  assign cfg_word      = cfg.chip[CHIP_W-1:CHIP_BIT_W];
  assign cfg_next_word = (cfg_word == cfg_last_word) ? '0 : cfg_word + CODE_ADDR_W'(1);

  // The minimal build has no direct-BOC replica, so both options are tied off.
  assign cfg_six_spc   = BOC_DIRECT_EN && cfg.six_spc;
  assign cfg_boc       = BOC_DIRECT_EN && cfg.boc;

  // --------------------------------------------------------------------------
  // Counter steps
  // --------------------------------------------------------------------------
  logic                   sample_last;
  logic                   chip_last;
  logic                   sec_last;
  logic                   word_end;
  logic                   word_cross;
  logic                   fill;
  logic [CODE_ADDR_W-1:0] next_addr_step;

  assign sample_last    = six_spc_q ? (sample_q == SUBCHIP_W'(5)) : (sample_q == SUBCHIP_W'(1));
  assign chip_last      = (chip_q == len_m1_q);
  assign sec_last       = (sec_q == sec_len_m1_q);
  assign word_end       = chip_last || (&chip_q[CHIP_BIT_W-1:0]);
  assign word_cross     = step && sample_last && word_end;
  assign fill           = pending_q && running_q && !restart;
  assign next_addr_step = (next_addr_q == last_word_q) ? '0 : next_addr_q + CODE_ADDR_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      buffer_q     <= 1'b0;
      len_m1_q     <= '0;
      last_word_q  <= '0;
      six_spc_q    <= 1'b0;
      boc_q        <= 1'b0;
      sec_code_q   <= '0;
      sec_len_m1_q <= '0;
      sample_q     <= '0;
      chip_q       <= '0;
      sec_q        <= '0;
      word_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      word_addr_q  <= '0;
      next_addr_q  <= '0;
    end else if (restart) begin
      running_q    <= 1'b1;
      buffer_q     <= cfg.code_buf;
      len_m1_q     <= cfg_len_m1;
      last_word_q  <= cfg_last_word;
      six_spc_q    <= cfg_six_spc;
      boc_q        <= cfg_boc;
      sec_code_q   <= cfg.sec_code;
      sec_len_m1_q <= cfg.sec_len_m1;
      sample_q     <= cfg.sample;
      chip_q       <= cfg.chip;
      sec_q        <= cfg.sec_index;
      word_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      word_addr_q  <= cfg_word;
      next_addr_q  <= cfg_next_word;
    end else begin
      if (stop) begin
        running_q <= 1'b0;
      end

      // Sample, chip and secondary counters
      if (step) begin
        if (sample_last) begin
          sample_q <= '0;
          chip_q   <= chip_last ? '0 : chip_q + CHIP_W'(1);
          if (chip_last) begin
            sec_q <= sec_last ? '0 : sec_q + SEC_IDX_W'(1);
          end
        end else begin
          sample_q <= sample_q + SUBCHIP_W'(1);
        end
      end

      // Word slots
      // A returning word always fills the first empty slot after any crossing
      // in the same cycle, because fetches are issued in stream order.
      if (word_cross) begin
        word_addr_q <= next_addr_q;
        next_addr_q <= next_addr_step;
      end
      if (fill && !(word_cross ? next_valid_q : word_valid_q)) begin
        word_valid_q <= 1'b1;
        next_valid_q <= 1'b0;
      end else if (fill) begin
        word_valid_q <= 1'b1;
        next_valid_q <= 1'b1;
      end else if (word_cross) begin
        word_valid_q <= next_valid_q;
        next_valid_q <= 1'b0;
      end
    end
  end

  // Word data
  always_ff @(posedge clk) begin
    if (fill && !(word_cross ? next_valid_q : word_valid_q)) begin
      word_q <= fetch_data;
    end else begin
      if (word_cross) begin
        word_q <= next_q;
      end
      if (fill) begin
        next_q <= fetch_data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Word fetch
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= fetch_request && fetch_grant;
    end
  end

  assign fetch_request = running_q && !restart && !stop && !pending_q &&
                         !(word_valid_q && next_valid_q);
  assign fetch_addr = word_valid_q ? next_addr_q : word_addr_q;

  // --------------------------------------------------------------------------
  // Replica bit
  // --------------------------------------------------------------------------
  logic subcarrier;

  assign subcarrier  = boc_q && (sample_q >= SUBCHIP_W'(3));

  assign replica_bit = word_q[chip_q[CHIP_BIT_W-1:0]] ^ sec_code_q[sec_q] ^ subcarrier;
  assign ready       = running_q && word_valid_q;
  assign buffer      = buffer_q;

endmodule
