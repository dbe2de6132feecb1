// ============================================================================
// pa_job_stage.sv : job staging registers and submit validation
// ============================================================================

module pa_job_stage
  import pa_pkg::*;
#(
    parameter  bit PORT1_EN      = 1'b1,
    parameter  bit BOC_DIRECT_EN = 1'b1,
    localparam int JOB_WORDS     = 12,
    localparam int JOB_WORD_W    = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     write,
    input  logic    [JOB_WORD_W-1:0] write_word,
    input  logic    [          31:0] wdata,
    input  logic    [           3:0] strb,
    input  logic    [JOB_WORD_W-1:0] read_word,
    output logic    [          31:0] rdata,
    output pa_job_t                  job,
    output logic                     absent,
    output logic                     out_of_range
);

  // --------------------------------------------------------------------------
  // Word positions
  // --------------------------------------------------------------------------
  localparam int WORD_MODE = int'(REG_JOB_MODE[5:2]);
  localparam int WORD_SHIFT = int'(REG_JOB_SHIFT[5:2]);
  localparam int WORD_CODE = int'(REG_JOB_CODE[5:2]);
  localparam int WORD_STEPS = int'(REG_JOB_STEPS[5:2]);
  localparam int WORD_SEC_CODE = int'(REG_JOB_SEC_CODE[5:2]);
  localparam int WORD_SEC = int'(REG_JOB_SEC[5:2]);
  localparam int WORD_CARR_START = int'(REG_JOB_CARR_START[5:2]);
  localparam int WORD_CARR_STEP = int'(REG_JOB_CARR_STEP[5:2]);
  localparam int WORD_RATE = int'(REG_JOB_RATE[5:2]);
  localparam int WORD_CDOPP_START = int'(REG_JOB_CDOPP_START[5:2]);
  localparam int WORD_CDOPP_STEP = int'(REG_JOB_CDOPP_STEP[5:2]);
  localparam int WORD_LOBE = int'(REG_JOB_LOBE[5:2]);

  // Only the defined fields of a word hold flops
  function automatic logic [31:0] field_mask(int word);
    case (word)
      WORD_MODE:  return 32'h0FFF_FFFF;
      WORD_SHIFT: return 32'h000F_FF1F;
      WORD_CODE:  return 32'h3FFF_3FFF;
      WORD_STEPS: return 32'h00FF_FF07;
      WORD_SEC:   return 32'h0000_1F1F;
      default:    return 32'hFFFF_FFFF;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Staging words
  // --------------------------------------------------------------------------
  logic [JOB_WORDS-1:0][31:0] words_q;
  logic [         31:0]       byte_mask;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{strb[b]}};
    end
  end

  for (genvar w = 0; w < JOB_WORDS; w++) begin : g_word
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        words_q[w] <= '0;
      end else if (write && write_word == JOB_WORD_W'(w)) begin
        words_q[w] <= ((words_q[w] & ~byte_mask) | (wdata & byte_mask)) & field_mask(w);
      end
    end
  end

  always_comb begin
    rdata = '0;
    if (read_word < JOB_WORD_W'(JOB_WORDS)) begin
      rdata = words_q[read_word];
    end
  end

  // --------------------------------------------------------------------------
  // Staged job
  // --------------------------------------------------------------------------
  always_comb begin
    job               = '0;
    job.tag           = words_q[WORD_MODE][7:0];
    job.port          = words_q[WORD_MODE][8];
    job.mode          = pa_mode_e'(words_q[WORD_MODE][10:9]);
    job.code_buf      = words_q[WORD_MODE][11];
    job.periods_m1    = words_q[WORD_MODE][13:12];
    job.npart         = words_q[WORD_MODE][18:14];
    job.k_m1          = words_q[WORD_MODE][24:19];
    job.tap_bank      = words_q[WORD_MODE][25];
    job.presum_log2   = words_q[WORD_MODE][27:26];
    job.out_shift     = words_q[WORD_SHIFT][4:0];
    job.dump_shift    = words_q[WORD_SHIFT][11:8];
    job.mag_shift     = words_q[WORD_SHIFT][15:12];
    job.excl          = words_q[WORD_SHIFT][19:16];
    job.code_len      = words_q[WORD_CODE][13:0];
    job.start_chip    = words_q[WORD_CODE][29:16];
    job.start_sample  = words_q[WORD_STEPS][2:0];
    job.code_steps_m1 = words_q[WORD_STEPS][15:8];
    job.dopp_steps_m1 = words_q[WORD_STEPS][23:16];
    job.sec_code      = words_q[WORD_SEC_CODE];
    job.sec_len_m1    = words_q[WORD_SEC][4:0];
    job.sec_start     = words_q[WORD_SEC][12:8];
    job.carr_start    = words_q[WORD_CARR_START];
    job.carr_step     = words_q[WORD_CARR_STEP];
    job.rate          = words_q[WORD_RATE];
    job.cdopp_start   = words_q[WORD_CDOPP_START];
    job.cdopp_step    = words_q[WORD_CDOPP_STEP];
    job.lobe          = words_q[WORD_LOBE];
  end

  // --------------------------------------------------------------------------
  // Validation
  // --------------------------------------------------------------------------
  // The checks are registered from the staging words. A submit comes at least
  // two cycles after the last staging write, so the flags are always current.
  localparam logic signed [31:0] CDOPP_START_LIMIT = CDOPP_START_MAX;
  localparam logic signed [31:0] CDOPP_STEP_LIMIT = CDOPP_STEP_MAX;

  logic [SUBCHIP_W-1:0] samples_per_chip;
  logic                 range_error;
  logic                 absent_error;

  assign samples_per_chip = (job.mode == MODE_BOC_DIR) ? 3'd6 : 3'd2;

  always_comb begin
    range_error = 1'b0;

    if (job.mode == MODE_BPSK10 && job.periods_m1 != '0) range_error = 1'b1;
    if (job.npart < NPART_W'(MIN_PARTIALS) || job.npart > NPART_W'(MAX_PARTIALS))
      range_error = 1'b1;
    if (job.out_shift > 5'(OUT_SHIFT_MAX)) range_error = 1'b1;
    if (job.code_len < CHIP_W'(MIN_CODE_LEN) || job.code_len > CHIP_W'(MAX_CODE_LEN))
      range_error = 1'b1;
    if (job.start_chip >= job.code_len) range_error = 1'b1;
    if (job.start_sample >= samples_per_chip) range_error = 1'b1;
    if (job.sec_start > job.sec_len_m1) range_error = 1'b1;
    if (job.rate == '0 || job.rate > RATE_MAX) range_error = 1'b1;

    if ($signed(
            job.cdopp_start
        ) > CDOPP_START_LIMIT || $signed(
            job.cdopp_start
        ) < -CDOPP_START_LIMIT) begin
      range_error = 1'b1;
    end
    if ($signed(
            job.cdopp_step
        ) > CDOPP_STEP_LIMIT || $signed(
            job.cdopp_step
        ) < -CDOPP_STEP_LIMIT) begin
      range_error = 1'b1;
    end
  end

  assign absent_error = (!PORT1_EN && job.port) || (!BOC_DIRECT_EN && job.mode == MODE_BOC_DIR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      absent       <= 1'b0;
      out_of_range <= 1'b1;
    end else begin
      absent       <= absent_error;
      out_of_range <= range_error;
    end
  end

endmodule
