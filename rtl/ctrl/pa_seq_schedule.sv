// ============================================================================
// pa_seq_schedule.sv : per-selection counters, tags and pass records
// ============================================================================

module pa_seq_schedule
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job start and settings
    input logic                     start,
    input logic    [ SEC_IDX_W-1:0] start_sec,
    // Only some job fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input pa_job_t                  job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [     SEQ_W-1:0] job_seq,
    input logic                     job_ctx,
    input logic                     sideband,
    input logic    [           2:0] periods,
    input logic    [INTERVAL_W-1:0] interval_last,
    input logic    [INTERVAL_W-1:0] partial_limit,

    // Grid
    input  logic [PASS_W-1:0] cur_pass,
    input  logic              cur_last,
    input  logic [ NCO_W-1:0] cur_carr_upper,
    input  logic [ NCO_W-1:0] cur_carr_lower,
    input  logic [ NCO_W-1:0] cur_rate,
    input  logic              nxt_valid,
    input  logic [ NCO_W-1:0] nxt_carr_upper,
    input  logic [ NCO_W-1:0] nxt_rate,
    output logic              advance,

    // Selection of the running job's port, in the cycle after sel
    input  logic                      job_sel,
    input  logic        [INDEX_W-1:0] job_index,
    input  logic        [COUNT_W-1:0] job_blanked,
    output pa_tag_t                   job_tag,
    output logic                      job_retune,
    output pa_retune_t                job_words,
    output logic                      record_push,
    output pa_passrec_t               record,

    // Result entries and abort
    input  logic reserve_ok,
    output logic reserve,
    input  logic abort,
    output logic abort_pending,

    // Windows
    input  logic                 next_ready,
    input  logic                 target_ready,
    input  logic                 swap_pending,
    input  logic                 builder_busy,
    output logic                 first_pass_tagged,
    output logic                 snap,
    output logic                 snap_target,
    output logic [SEC_IDX_W-1:0] snap_sec,
    output logic [          6:0] snap_distance,
    output logic                 builder_cancel,
    output logic                 head_window_free,

    // Status
    output logic running,
    output logic held,
    output logic last_job_now,
    output logic last_job_next
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam logic [6:0] DISTANCE_MAX = 7'd64;

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_ACTIVE,
    RUN_WAIT
  } run_state_e;

  // --------------------------------------------------------------------------
  // Schedule state, for the next selection of the job
  // --------------------------------------------------------------------------
  run_state_e                  state_r;
  logic                        first_job_r;
  logic                        first_pass_r;
  logic       [INTERVAL_W-1:0] position_r;
  logic       [INTERVAL_W-1:0] accumulator_r;
  logic       [           5:0] interval_r;
  logic       [ SEC_IDX_W-1:0] sec_r;
  logic                        abort_r;
  logic                        entry_r;
  logic                        target_needed_r;
  logic       [           6:0] distance_r;
  logic       [           6:0] countdown_r;
  logic                        next_snapped_r;
  logic       [   INDEX_W-1:0] pass_index_r;
  logic       [   COUNT_W-1:0] pass_blanked_r;

  // --------------------------------------------------------------------------
  // Prepared flags and sums, one cycle behind the state
  // --------------------------------------------------------------------------
  logic                        at_boundary_q;
  logic                        ends_interval_q;
  logic                        ends_partial_q;
  logic                        ends_pass_q;
  logic       [INTERVAL_W-1:0] position_inc_q;
  logic       [INTERVAL_W-1:0] accumulator_add_q;
  logic       [INTERVAL_W-1:0] accumulator_sub_q;
  logic       [ SEC_IDX_W-1:0] sec_inc_q;
  pa_retune_t                  words_q;

  logic       [           7:0] sec_sum;
  logic       [           7:0] sec_modulus;
  logic       [           7:0] sec_stage1;
  logic       [           7:0] sec_stage2;
  logic       [ SEC_IDX_W-1:0] sec_stage3;

  // The next secondary index is at most 35 and below eight moduli, so three
  // shifted subtractions reduce it.
  always_comb begin
    sec_sum     = 8'(sec_r) + 8'(periods);
    sec_modulus = 8'(job.sec_len_m1) + 8'd1;
    sec_stage1  = (sec_sum >= (sec_modulus << 2)) ? sec_sum - (sec_modulus << 2) : sec_sum;
    sec_stage2  = (sec_stage1 >= (sec_modulus << 1)) ? sec_stage1 - (sec_modulus << 1) : sec_stage1;
    sec_stage3  = SEC_IDX_W'((sec_stage2 >= sec_modulus) ? sec_stage2 - sec_modulus : sec_stage2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_boundary_q     <= 1'b0;
      ends_interval_q   <= 1'b0;
      ends_partial_q    <= 1'b0;
      ends_pass_q       <= 1'b0;
      position_inc_q    <= '0;
      accumulator_add_q <= '0;
      accumulator_sub_q <= '0;
      sec_inc_q         <= '0;
      words_q           <= '0;
    end else begin
      at_boundary_q     <= (position_r == '0);
      ends_interval_q   <= (position_r == interval_last);
      ends_partial_q    <= (accumulator_r >= partial_limit);
      ends_pass_q       <= (interval_r == job.k_m1);
      position_inc_q    <= position_r + 1'b1;
      accumulator_add_q <= accumulator_r + INTERVAL_W'(job.npart);
      accumulator_sub_q <= accumulator_r - partial_limit;
      sec_inc_q         <= sec_stage3;
      if (interval_r == job.k_m1) begin
        words_q.carr <= nxt_carr_upper;
        words_q.rate <= nxt_rate;
      end else begin
        words_q.carr <= interval_r[0] ? cur_carr_upper : cur_carr_lower;
        words_q.rate <= cur_rate;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Selection processing
  // --------------------------------------------------------------------------
  run_state_e                  state_d;
  logic                        first_job_d;
  logic                        first_pass_d;
  logic       [INTERVAL_W-1:0] position_d;
  logic       [INTERVAL_W-1:0] accumulator_d;
  logic       [           5:0] interval_d;
  logic       [ SEC_IDX_W-1:0] sec_d;
  logic                        abort_d;
  logic                        entry_d;
  logic                        target_needed_d;
  logic       [           6:0] distance_d;
  logic       [           6:0] countdown_d;
  logic                        next_snapped_d;
  logic                        pass_begins;
  logic                        used;
  logic                        snap_next_go;
  logic                        snap_target_go;

  assign used = job_sel && !abort_r &&
                ((state_r == RUN_ACTIVE) ||
                 ((state_r == RUN_WAIT) && entry_r && !target_needed_r && (countdown_r == '0) &&
                  at_boundary_q && target_ready));
  assign pass_begins = used && ((state_r == RUN_WAIT) || first_pass_r);

  assign snap_next_go   = !job_sel && !builder_busy && (state_r == RUN_ACTIVE) && !first_pass_r &&
                          !cur_last && nxt_valid && !next_snapped_r && !swap_pending && !abort_r &&
                          !abort;
  assign snap_target_go = !job_sel && !builder_busy && (state_r == RUN_WAIT) && entry_r &&
                          target_needed_r && !swap_pending && !abort_r && !abort;

  always_comb begin
    state_d           = state_r;
    first_job_d       = first_job_r;
    first_pass_d      = first_pass_r;
    position_d        = position_r;
    accumulator_d     = accumulator_r;
    interval_d        = interval_r;
    sec_d             = sec_r;
    abort_d           = abort_r || abort;
    entry_d           = entry_r;
    target_needed_d   = target_needed_r;
    distance_d        = distance_r;
    countdown_d       = countdown_r;
    next_snapped_d    = next_snapped_r;

    job_tag           = '0;
    job_retune        = 1'b0;
    job_words         = words_q;
    record_push       = 1'b0;
    record            = '0;
    record.tag        = job.tag;
    record.seq        = job_seq;
    record.port       = job.port;
    record.pass       = cur_pass;
    reserve           = 1'b0;
    advance           = 1'b0;
    builder_cancel    = abort;
    first_pass_tagged = 1'b0;

    // ---- Counters of every selection of the job ----
    if (job_sel) begin
      first_job_d = 1'b0;
      position_d = ends_interval_q ? '0 : position_inc_q;
      accumulator_d = ends_interval_q ? '0 : (ends_partial_q ? accumulator_sub_q : accumulator_add_q);
      if (ends_interval_q) begin
        sec_d = sec_inc_q;
      end
    end

    // ---- End token ----
    if (job_sel && abort_r && ((state_r == RUN_ACTIVE) || entry_r)) begin
      job_tag.end_token = 1'b1;
      job_tag.first_job = first_job_r;
      job_tag.ctx       = job_ctx;
      record_push       = 1'b1;
      record.last_job   = 1'b1;
      record.aborted    = 1'b1;
      record.start      = job_index;
      record.blanked    = '0;
      state_d           = RUN_IDLE;
      builder_cancel    = 1'b1;
    end

    // ---- Used sample ----
    if (used) begin
      job_tag.use_sample = 1'b1;
      job_tag.first_job  = first_job_r;
      job_tag.first_pass = pass_begins;
      job_tag.last_part  = ends_partial_q;
      job_tag.last_int   = ends_interval_q;
      job_tag.last_pass  = ends_interval_q && ends_pass_q;
      job_tag.last_job   = ends_interval_q && ends_pass_q && cur_last;
      job_tag.ctx        = job_ctx;
      job_tag.lobe       = sideband && interval_r[0];
      first_pass_tagged  = pass_begins;
      first_pass_d       = 1'b0;
      state_d            = RUN_ACTIVE;
      if (pass_begins && (state_r == RUN_WAIT)) begin
        builder_cancel = 1'b1;
      end

      if (ends_interval_q && ends_pass_q) begin
        record_push    = 1'b1;
        record.start   = pass_index_r;
        record.blanked = split_add(job_blanked, ~pass_blanked_r, 1'b1);
        record.last_job = cur_last;
        if (cur_last) begin
          state_d = RUN_IDLE;
        end else begin
          // Next pass: start at the next selection, or wait
          job_retune      = 1'b1;
          advance         = 1'b1;
          builder_cancel  = 1'b1;
          interval_d      = '0;
          next_snapped_d  = 1'b0;
          entry_d         = reserve_ok;
          reserve         = reserve_ok;
          distance_d      = 7'd1;
          target_needed_d = 1'b0;
          if (reserve_ok && next_ready) begin
            first_pass_d = 1'b1;
          end else begin
            state_d         = RUN_WAIT;
            target_needed_d = reserve_ok;
          end
        end
      end else if (ends_interval_q) begin
        job_retune = 1'b1;
        interval_d = interval_r + 1'b1;
      end
    end

    // ---- Waiting pass ----
    if (job_sel && !abort_r && (state_r == RUN_WAIT) && !used && entry_r && !target_needed_r) begin
      if (countdown_r == '0) begin
        if (at_boundary_q) begin
          // The window missed this boundary. Aim twice as far ahead, so that
          // intervals shorter than a window load cannot hold the pass forever.
          target_needed_d = 1'b1;
          distance_d      = (distance_r >= (DISTANCE_MAX >> 1)) ? DISTANCE_MAX : distance_r << 1;
        end
      end else if (ends_interval_q) begin
        countdown_d = countdown_r - 1'b1;
      end
    end

    if ((state_r == RUN_WAIT) && !entry_r && reserve_ok) begin
      reserve         = 1'b1;
      entry_d         = 1'b1;
      target_needed_d = !abort_r;
      distance_d      = 7'd1;
    end

    // ---- Window snapshots ----
    if (snap_next_go) begin
      next_snapped_d = 1'b1;
    end
    if (snap_target_go) begin
      target_needed_d = 1'b0;
      countdown_d     = distance_r;
    end
  end

  assign snap          = snap_next_go || snap_target_go;
  assign snap_target   = snap_target_go;
  assign snap_sec      = sec_r;
  assign snap_distance = snap_target_go ? distance_r : 7'(job.k_m1) + 7'd1 - 7'(interval_r);

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r         <= RUN_IDLE;
      first_job_r     <= 1'b0;
      first_pass_r    <= 1'b0;
      position_r      <= '0;
      accumulator_r   <= '0;
      interval_r      <= '0;
      sec_r           <= '0;
      abort_r         <= 1'b0;
      entry_r         <= 1'b0;
      target_needed_r <= 1'b0;
      distance_r      <= 7'd1;
      countdown_r     <= '0;
      next_snapped_r  <= 1'b0;
      pass_index_r    <= '0;
      pass_blanked_r  <= '0;
    end else if (start) begin
      state_r         <= RUN_ACTIVE;
      first_job_r     <= 1'b1;
      first_pass_r    <= 1'b1;
      position_r      <= '0;
      accumulator_r   <= '0;
      interval_r      <= '0;
      sec_r           <= start_sec;
      abort_r         <= 1'b0;
      entry_r         <= 1'b0;
      target_needed_r <= 1'b0;
      distance_r      <= 7'd1;
      countdown_r     <= '0;
      next_snapped_r  <= 1'b0;
    end else begin
      state_r         <= state_d;
      first_job_r     <= first_job_d;
      first_pass_r    <= first_pass_d;
      position_r      <= position_d;
      accumulator_r   <= accumulator_d;
      interval_r      <= interval_d;
      sec_r           <= sec_d;
      abort_r         <= abort_d && (state_d != RUN_IDLE);
      entry_r         <= entry_d;
      target_needed_r <= target_needed_d;
      distance_r      <= distance_d;
      countdown_r     <= countdown_d;
      next_snapped_r  <= next_snapped_d;
      if (first_pass_tagged) begin
        pass_index_r   <= job_index;
        pass_blanked_r <= job_blanked;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign running = (state_r != RUN_IDLE);
  assign held = (state_r == RUN_WAIT);
  assign abort_pending = abort_r;
  assign last_job_now = job_sel && job_tag.last_job;
  assign last_job_next    = (state_r == RUN_ACTIVE) && !abort_r && ends_interval_q && ends_pass_q &&
                            cur_last;
  assign head_window_free = (state_r == RUN_IDLE) ||
                            ((state_r == RUN_ACTIVE) && !first_pass_r && cur_last);

endmodule
