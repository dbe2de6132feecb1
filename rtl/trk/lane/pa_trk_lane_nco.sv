// ============================================================================
// pa_trk_lane_nco.sv : code and carrier NCOs, chip count and intervals
// ============================================================================

module pa_trk_lane_nco
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Load, start and commits
    input logic                           load,
    input pa_trk_lane_nco_t               restore,
    input logic                           start,
    input logic             [  NCO_W-1:0] start_code_frac,
    input logic             [  NCO_W-1:0] start_carr_frac,
    input logic             [EPOCH_W-1:0] start_epoch,
    input pa_trk_words_t                  start_words,
    input logic                           commit_now,
    input logic                           commit_pend,
    input pa_trk_words_t                  commit_words,

    // Loaded channel
    input logic [CHIP_W-1:0] code_len_m1,

    // Steps
    input logic step,
    input logic prime_ready,

    // Lead position
    output logic              lead_adv,
    output logic [CHIP_W-1:0] lead_index,
    output logic              lead_last,
    output logic              word_end,
    output logic              entering_last,

    // Phases and interval
    output logic                           interval_end,
    output logic             [  NCO_W-1:0] code_frac,
    output logic             [  NCO_W-1:0] carr_frac,
    output logic             [  NCO_W-1:0] carr_cycles,
    output logic             [EPOCH_W-1:0] epoch,
    output logic             [  SEQ_W-1:0] seq,
    output logic             [  TAG_W-1:0] tag,
    output logic             [SHIFT_W-1:0] shift,
    output pa_trk_lane_nco_t               state
);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic                        fresh_q;
  logic          [PRIME_W-1:0] prime_q;
  logic                        prime_wait_q;
  logic          [  NCO_W-1:0] code_frac_q;
  logic          [ CHIP_W-1:0] lead_q;
  logic          [EPOCH_W-1:0] epoch_q;
  logic          [    N_W-1:0] interval_epochs_q;
  logic          [  NCO_W-1:0] carr_frac_q;
  logic          [  NCO_W-1:0] carr_cycles_q;
  logic          [DELTA_W-1:0] carr_delta_q;
  pa_trk_words_t               words_q;
  logic                        pending_valid_q;
  pa_trk_words_t               pending_q;
  logic          [  SEQ_W-1:0] seq_q;

  // Compare flags and the next lead index are registered from the lead
  // index, so they lag it by one cycle. This is safe because the chip count
  // advances at most every other sample and the lead steps of a start are
  // spaced the same way. The carry of the code phase then only selects.
  logic                        lead_last_q;
  logic                        prompt_last_q;
  logic                        word_end_q;
  logic                        entering_last_q;
  logic                        interval_last_q;
  logic          [ CHIP_W-1:0] lead_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_last_q     <= 1'b0;
      prompt_last_q   <= 1'b0;
      word_end_q      <= 1'b0;
      entering_last_q <= 1'b0;
      interval_last_q <= 1'b0;
      lead_next_q     <= '0;
    end else begin
      lead_last_q     <= lead_q == code_len_m1;
      prompt_last_q   <= lead_q == CHIP_W'(1);
      word_end_q      <= &lead_q[BIT_W-1:0];
      entering_last_q <= lead_q[CHIP_W-1:BIT_W] + WORD_IDX_W'(1) == code_len_m1[CHIP_W-1:BIT_W];
      interval_last_q <= interval_epochs_q == words_q.n - N_W'(1);
      lead_next_q     <= (lead_q == code_len_m1) ? '0 : lead_q + CHIP_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  logic [NCO_W:0] code_sum;
  logic [NCO_W:0] carr_sum;
  logic           chip_adv;
  logic           prime_step;
  logic           epoch_wrap;
  logic           ending;

  assign code_sum   = pa_pkg::split_add_carry(code_frac_q, words_q.code_rate, 1'b0);
  assign carr_sum   = pa_pkg::split_add_carry(carr_frac_q, words_q.carr_word, 1'b0);
  assign chip_adv   = step && code_sum[NCO_W];
  assign prime_step = prime_ready && !step && !prime_wait_q && prime_q != PRIME_W'(PRIME_STEPS);
  assign epoch_wrap = chip_adv && prompt_last_q;
  assign ending     = epoch_wrap && interval_last_q;

  // --------------------------------------------------------------------------
  // Code phase and lead
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_frac_q  <= '0;
      lead_q       <= '0;
      prime_q      <= '0;
      prime_wait_q <= 1'b0;
    end else if (load) begin
      code_frac_q  <= start ? start_code_frac : restore.code_frac;
      lead_q       <= start ? '0 : restore.lead_index;
      prime_q      <= start ? '0 : restore.prime;
      prime_wait_q <= 1'b0;
    end else begin
      if (step) begin
        code_frac_q <= code_sum[NCO_W-1:0];
      end
      if (lead_adv) begin
        lead_q <= lead_next_q;
      end
      if (prime_step) begin
        prime_q <= prime_q + PRIME_W'(1);
      end
      prime_wait_q <= prime_step;
    end
  end

  // --------------------------------------------------------------------------
  // Epochs and intervals
  // --------------------------------------------------------------------------
  // The epoch count, the epochs of the interval and the sequence number
  // count a cycle after the step that wraps the epoch, to keep their
  // increments off the carry of the code phase. The dump register reads
  // the old sequence number at the interval end and the new epoch count
  // two cycles after it.
  logic epoch_wrap_q;
  logic ending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_wrap_q <= 1'b0;
      ending_q     <= 1'b0;
    end else begin
      epoch_wrap_q <= epoch_wrap;
      ending_q     <= ending;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q           <= '0;
      interval_epochs_q <= '0;
      seq_q             <= '0;
      fresh_q           <= 1'b0;
    end else if (load) begin
      epoch_q           <= start ? start_epoch : restore.epoch;
      interval_epochs_q <= start ? '0 : restore.interval_epochs;
      seq_q             <= start ? '0 : restore.seq;
      fresh_q           <= start ? 1'b1 : restore.fresh;
    end else begin
      if (epoch_wrap_q) begin
        epoch_q           <= epoch_q + EPOCH_W'(1);
        interval_epochs_q <= ending_q ? '0 : interval_epochs_q + N_W'(1);
      end
      if (ending_q) begin
        seq_q <= seq_q + SEQ_W'(1);
      end
      if (step) begin
        fresh_q <= ending;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Words in force and pending commit
  // --------------------------------------------------------------------------
  // A commit loaded while the channel waits at the first sample of an
  // interval, or before its start, is put in force at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_q         <= '0;
      pending_valid_q <= 1'b0;
      pending_q       <= '0;
    end else if (load) begin
      if (commit_now) begin
        words_q <= commit_words;
      end else if (start) begin
        words_q <= start_words;
      end else begin
        words_q <= restore.words;
      end
      pending_valid_q <= commit_pend || (!start && !commit_now && restore.pending_valid);
      pending_q       <= commit_pend ? commit_words : restore.pending;
    end else if (ending && pending_valid_q) begin
      words_q         <= pending_q;
      pending_valid_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Carrier phase
  // --------------------------------------------------------------------------
  // The cycle count lags the fraction by one cycle. The true count is
  // carr_cycles_q plus the signed carr_delta_q, and the delta is zero a
  // cycle after the last step.
  logic [DELTA_W-1:0] step_delta;

  always_comb begin
    case ({
      carr_sum[NCO_W], words_q.carr_word[NCO_W-1]
    })
      2'b10:   step_delta = DELTA_PLUS;
      2'b01:   step_delta = DELTA_MINUS;
      default: step_delta = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carr_frac_q   <= '0;
      carr_cycles_q <= '0;
      carr_delta_q  <= '0;
    end else if (load) begin
      carr_frac_q   <= start ? start_carr_frac : restore.carr_frac;
      carr_cycles_q <= start ? '0 : restore.carr_cycles;
      carr_delta_q  <= '0;
    end else begin
      if (step) begin
        carr_frac_q <= carr_sum[NCO_W-1:0];
      end
      carr_cycles_q <= step_count(carr_cycles_q, carr_delta_q);
      carr_delta_q  <= step ? step_delta : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign lead_adv      = chip_adv || prime_step;
  assign lead_index    = lead_q;
  assign lead_last     = lead_last_q;
  assign word_end      = word_end_q;
  assign entering_last = entering_last_q;
  assign interval_end  = ending;
  assign code_frac     = code_frac_q;
  assign carr_frac     = carr_frac_q;
  assign carr_cycles   = carr_cycles_q;
  assign epoch         = epoch_q;
  assign seq           = seq_q;
  assign tag           = words_q.tag;
  assign shift         = words_q.shift;

  always_comb begin
    state                 = '0;
    state.fresh           = fresh_q;
    state.prime           = prime_q;
    state.code_frac       = code_frac_q;
    state.lead_index      = lead_q;
    state.epoch           = epoch_q;
    state.interval_epochs = interval_epochs_q;
    state.carr_frac       = carr_frac_q;
    state.carr_cycles     = carr_cycles_q;
    state.words           = words_q;
    state.pending_valid   = pending_valid_q;
    state.pending         = pending_q;
    state.seq             = seq_q;
  end

endmodule
