// ============================================================================
// pa_seq_grid.sv : code and Doppler stepping of the sweep
// ============================================================================

module pa_seq_grid
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job settings, stable while the job runs
    // Only some job fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input pa_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    six_spc,
    input logic    sideband,

    // Control, with the job's first code Doppler word
    input logic             load,
    input logic [NCO_W-1:0] load_rate,
    input logic             advance,

    // Current pass
    output logic [   PASS_W-1:0] cur_pass,
    output logic                 cur_last,
    output logic [   CHIP_W-1:0] cur_chip,
    output logic [SUBCHIP_W-1:0] cur_sample,
    output logic [    NCO_W-1:0] cur_carr_upper,
    output logic [    NCO_W-1:0] cur_carr_lower,
    output logic [    NCO_W-1:0] cur_rate,

    // Next pass
    output logic                 nxt_valid,
    output logic [   CHIP_W-1:0] nxt_chip,
    output logic [SUBCHIP_W-1:0] nxt_sample,
    output logic [    NCO_W-1:0] nxt_carr_upper,
    output logic [    NCO_W-1:0] nxt_rate
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // One pass step is 1,024 samples: 512 chips at two samples per chip, and
  // 170 chips plus 4 samples at six.
  localparam logic [CHIP_W-1:0] STEP_CHIPS_TWO = CHIP_W'(512);
  localparam logic [CHIP_W-1:0] STEP_CHIPS_SIX = CHIP_W'(170);
  localparam int SAMPLE_WORK_W = SUBCHIP_W + 1;
  localparam logic [SUBCHIP_W-1:0] STEP_SAMPLES_SIX = SUBCHIP_W'(4);
  localparam logic [SAMPLE_WORK_W-1:0] SIX = SAMPLE_WORK_W'(6);
  localparam int REDUCE_STEPS = 6;
  localparam int WIDE_CHIP_W = CHIP_W + REDUCE_STEPS;
  localparam int HALF_W = NCO_W / 2;
  localparam logic [2:0] UPPER_LOW_STEP = 3'(REDUCE_STEPS - 1);
  localparam logic [2:0] UPPER_HIGH_STEP = 3'(REDUCE_STEPS - 2);

  typedef enum logic [1:0] {
    GRID_IDLE,
    GRID_STEP,
    GRID_CARRY,
    GRID_REDUCE
  } grid_state_e;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  grid_state_e                     state_r;
  logic        [              2:0] reduce_step_r;
  logic        [       STEP_W-1:0] cur_code_r;
  logic        [       STEP_W-1:0] cur_dopp_r;
  logic        [        NCO_W-1:0] cur_carr_r;
  logic                            wrap_r;
  logic        [       STEP_W-1:0] nxt_code_r;
  logic        [       STEP_W-1:0] nxt_dopp_r;
  logic        [        NCO_W-1:0] nxt_carr_r;
  logic                            nxt_last_r;
  logic        [       CHIP_W-1:0] chip_work_r;
  logic        [SAMPLE_WORK_W-1:0] sample_work_r;
  logic                            carr_carry_r;
  logic                            rate_carry_r;
  logic                            upper_carry_r;
  logic                            lower_carry_r;

  logic                            wrap;
  logic        [  WIDE_CHIP_W-1:0] reduce_modulus;
  logic        [       CHIP_W-1:0] chip_reduced;
  logic        [       CHIP_W-1:0] chip_step;
  logic        [    SUBCHIP_W-1:0] sample_step;
  logic        [        NCO_W-1:0] carr_step;
  logic        [        NCO_W-1:0] carr_step_r;
  logic        [        NCO_W-1:0] rate_step;
  logic        [        NCO_W-1:0] rate_step_r;
  logic        [        NCO_W-1:0] lobe;
  logic        [        NCO_W-1:0] lobe_inverted;

  assign wrap = (cur_code_r == job.code_steps_m1);
  assign reduce_modulus = WIDE_CHIP_W'(job.code_len) << reduce_step_r;
  assign chip_reduced   = (WIDE_CHIP_W'(chip_work_r) >= reduce_modulus) ?
                          CHIP_W'(WIDE_CHIP_W'(chip_work_r) - reduce_modulus) : chip_work_r;
  assign chip_step = six_spc ? STEP_CHIPS_SIX : STEP_CHIPS_TWO;
  assign sample_step = six_spc ? STEP_SAMPLES_SIX : '0;

  // 32-bit words are stepped 16 bits a cycle, the low halves with a carry
  // out and the high halves a cycle later, so that no carry chain is longer
  // than 17 bits. The Doppler step applies where the code steps wrap, and the
  // lower side band adds the inverted lobe.
  assign carr_step = wrap ? job.carr_step : '0;
  assign carr_step_r = wrap_r ? job.carr_step : '0;
  assign rate_step = wrap ? job.cdopp_step : '0;
  assign rate_step_r = wrap_r ? job.cdopp_step : '0;
  assign lobe = sideband ? job.lobe : '0;
  assign lobe_inverted = ~lobe;

  // Each function reads one half of its words
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HALF_W:0] low_sum(input logic [NCO_W-1:0] a, input logic [NCO_W-1:0] b,
                                              input logic carry);
    return (HALF_W + 1)'(a[HALF_W-1:0]) + (HALF_W + 1)'(b[HALF_W-1:0]) + (HALF_W + 1)'(carry);
  endfunction

  function automatic logic [HALF_W-1:0] high_sum(input logic [NCO_W-1:0] a,
                                                 input logic [NCO_W-1:0] b, input logic carry);
    return a[NCO_W-1:HALF_W] + b[NCO_W-1:HALF_W] + HALF_W'(carry);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Pass stepping
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r        <= GRID_IDLE;
      reduce_step_r  <= '0;
      cur_pass       <= '0;
      cur_last       <= 1'b0;
      cur_code_r     <= '0;
      cur_dopp_r     <= '0;
      cur_chip       <= '0;
      cur_sample     <= '0;
      cur_carr_r     <= '0;
      cur_carr_upper <= '0;
      cur_carr_lower <= '0;
      cur_rate       <= '0;
      wrap_r         <= 1'b0;
      nxt_valid      <= 1'b0;
      nxt_code_r     <= '0;
      nxt_dopp_r     <= '0;
      nxt_carr_r     <= '0;
      nxt_carr_upper <= '0;
      nxt_rate       <= '0;
      nxt_last_r     <= 1'b0;
      nxt_chip       <= '0;
      nxt_sample     <= '0;
      chip_work_r    <= '0;
      sample_work_r  <= '0;
      carr_carry_r   <= 1'b0;
      rate_carry_r   <= 1'b0;
      upper_carry_r  <= 1'b0;
      lower_carry_r  <= 1'b0;
    end else if (load) begin
      state_r    <= GRID_STEP;
      cur_pass   <= '0;
      cur_last   <= (job.code_steps_m1 == '0) && (job.dopp_steps_m1 == '0);
      cur_code_r <= '0;
      cur_dopp_r <= '0;
      cur_chip   <= job.start_chip;
      cur_sample <= job.start_sample;
      cur_carr_r <= job.carr_start;
      cur_rate   <= load_rate;
      nxt_valid  <= 1'b0;
    end else if (advance) begin
      state_r    <= GRID_STEP;
      cur_pass   <= cur_pass + 1'b1;
      cur_last   <= nxt_last_r;
      cur_code_r <= nxt_code_r;
      cur_dopp_r <= nxt_dopp_r;
      cur_chip   <= nxt_chip;
      cur_sample <= nxt_sample;
      cur_carr_r <= nxt_carr_r;
      cur_rate   <= nxt_rate;
      nxt_valid  <= 1'b0;
    end else begin
      unique case (state_r)
        GRID_IDLE: ;

        // Words and offset of the following pass, low halves
        GRID_STEP: begin
          wrap_r <= wrap;
          nxt_code_r <= wrap ? '0 : cur_code_r + 1'b1;
          nxt_dopp_r <= wrap ? cur_dopp_r + 1'b1 : cur_dopp_r;
          {carr_carry_r, nxt_carr_r[HALF_W-1:0]} <= low_sum(cur_carr_r, carr_step, 1'b0);
          {rate_carry_r, nxt_rate[HALF_W-1:0]} <= low_sum(cur_rate, rate_step, 1'b0);
          {upper_carry_r, cur_carr_upper[HALF_W-1:0]} <= low_sum(cur_carr_r, lobe, 1'b0);
          {lower_carry_r, cur_carr_lower[HALF_W-1:0]} <= low_sum(cur_carr_r, lobe_inverted, 1'b1);
          chip_work_r <= cur_chip + chip_step;
          sample_work_r <= SAMPLE_WORK_W'(cur_sample) + SAMPLE_WORK_W'(sample_step);
          state_r <= GRID_CARRY;
        end

        // High halves
        GRID_CARRY: begin
          if (sample_work_r >= SIX) begin
            sample_work_r <= sample_work_r - SIX;
            chip_work_r   <= chip_work_r + 1'b1;
          end
          nxt_carr_r[NCO_W-1:HALF_W] <= high_sum(cur_carr_r, carr_step_r, carr_carry_r);
          nxt_rate[NCO_W-1:HALF_W] <= high_sum(cur_rate, rate_step_r, rate_carry_r);
          cur_carr_upper[NCO_W-1:HALF_W] <= high_sum(cur_carr_r, lobe, upper_carry_r);
          cur_carr_lower[NCO_W-1:HALF_W] <= high_sum(cur_carr_r, lobe_inverted, lower_carry_r);
          nxt_last_r <= (nxt_code_r == job.code_steps_m1) && (nxt_dopp_r == job.dopp_steps_m1);
          reduce_step_r <= 3'(REDUCE_STEPS - 1);
          state_r <= GRID_REDUCE;
        end

        // Offset modulo L, one shifted subtraction a cycle, beside the two
        // halves of the next pass's upper carrier word
        GRID_REDUCE: begin
          chip_work_r <= chip_reduced;
          if (reduce_step_r == UPPER_LOW_STEP) begin
            {upper_carry_r, nxt_carr_upper[HALF_W-1:0]} <= low_sum(nxt_carr_r, lobe, 1'b0);
          end
          if (reduce_step_r == UPPER_HIGH_STEP) begin
            nxt_carr_upper[NCO_W-1:HALF_W] <= high_sum(nxt_carr_r, lobe, upper_carry_r);
          end
          if (reduce_step_r == '0) begin
            state_r    <= GRID_IDLE;
            nxt_valid  <= 1'b1;
            nxt_chip   <= wrap_r ? job.start_chip : chip_reduced;
            nxt_sample <= wrap_r ? job.start_sample : SUBCHIP_W'(sample_work_r);
          end else begin
            reduce_step_r <= reduce_step_r - 1'b1;
          end
        end
      endcase

    end
  end

endmodule
