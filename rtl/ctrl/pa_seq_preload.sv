// ============================================================================
// pa_seq_preload.sv : replica window requests of the sequencer
// ============================================================================

module pa_seq_preload
  import pa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue head
    input logic    head_valid,
    // Only some job fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input pa_job_t head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    head_window_free,

    // Running job
    // Only some job fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input pa_job_t                 job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [          2:0] periods,
    input logic    [   CHIP_W-1:0] cur_chip,
    input logic    [SUBCHIP_W-1:0] cur_sample,
    input logic    [   CHIP_W-1:0] nxt_chip,
    input logic    [SUBCHIP_W-1:0] nxt_sample,

    // Snapshots from the schedule
    input  logic                 snap,
    input  logic                 snap_target,
    input  logic [SEC_IDX_W-1:0] snap_sec,
    input  logic [          6:0] snap_distance,
    input  logic                 builder_cancel,
    output logic                 builder_busy,

    // Swaps
    input  logic first_pass_tagged,
    output logic swap_pending,

    // Window state
    output logic head_ready,
    output logic next_ready,
    output logic target_ready,

    pa_preload_if.control preload
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LOAD_NONE,
    LOAD_HEAD,
    LOAD_NEXT,
    LOAD_TARGET
  } load_kind_e;

  localparam int SEC_SUM_W = 10;
  localparam int SEC_REDUCE = 9;
  localparam int SEC_WIDE_W = SEC_SUM_W + 5;

  // --------------------------------------------------------------------------
  // Head window settings
  // --------------------------------------------------------------------------
  pa_precfg_t head_cfg;
  logic       head_match;

  always_comb begin
    head_cfg            = '0;
    head_cfg.code_buf   = head.code_buf;
    head_cfg.code_len   = head.code_len;
    head_cfg.six_spc    = (head.mode == MODE_BOC_DIR);
    head_cfg.boc        = (head.mode == MODE_BOC_DIR);
    head_cfg.sec_code   = head.sec_code;
    head_cfg.sec_len_m1 = head.sec_len_m1;
    head_cfg.chip       = head.start_chip;
    head_cfg.sample     = head.start_sample;
    head_cfg.sec_index  = head.sec_start;
  end

  // --------------------------------------------------------------------------
  // Secondary index builder
  // --------------------------------------------------------------------------
  // The index at a boundary D intervals ahead is (base + D (PERIODS + 1))
  // modulo (SEC_LEN + 1). At most 287 before reduction, so nine shifted
  // subtractions, one a cycle.
  logic                  builder_target_r;
  logic                  builder_dropped_r;
  logic [           3:0] builder_step_r;
  logic [ SEC_SUM_W-1:0] builder_value_r;
  logic [           8:0] snap_periods;
  logic [SEC_WIDE_W-1:0] builder_modulus;
  logic [ SEC_SUM_W-1:0] builder_reduced;
  logic                  builder_finish;
  logic                  builder_issue;

  always_comb begin
    case (periods)
      3'd1:    snap_periods = 9'(snap_distance);
      3'd2:    snap_periods = 9'(snap_distance) << 1;
      3'd3:    snap_periods = (9'(snap_distance) << 1) + 9'(snap_distance);
      default: snap_periods = 9'(snap_distance) << 2;
    endcase
  end

  assign builder_modulus = (SEC_WIDE_W'(job.sec_len_m1) + 1'b1) << builder_step_r;
  assign builder_reduced = (SEC_WIDE_W'(builder_value_r) >= builder_modulus) ?
                           SEC_SUM_W'(SEC_WIDE_W'(builder_value_r) - builder_modulus) :
                           builder_value_r;
  assign builder_finish = builder_busy && (builder_step_r == '0);
  assign builder_issue = builder_finish && !builder_dropped_r && !builder_cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      builder_busy      <= 1'b0;
      builder_target_r  <= 1'b0;
      builder_dropped_r <= 1'b0;
      builder_step_r    <= '0;
      builder_value_r   <= '0;
    end else if (snap) begin
      builder_busy      <= 1'b1;
      builder_target_r  <= snap_target;
      builder_dropped_r <= 1'b0;
      builder_step_r    <= 4'(SEC_REDUCE - 1);
      builder_value_r   <= SEC_SUM_W'(snap_sec) + SEC_SUM_W'(snap_periods);
    end else if (builder_busy) begin
      builder_value_r <= builder_reduced;
      if (builder_cancel) begin
        builder_dropped_r <= 1'b1;
      end
      if (builder_step_r == '0) begin
        builder_busy <= 1'b0;
      end else begin
        builder_step_r <= builder_step_r - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  load_kind_e kind_r;
  logic       began_r;
  logic       head_same_r;
  logic       head_done_r;
  logic       head_go;
  pa_precfg_t job_cfg;

  assign head_match = (preload.cfg == head_cfg);
  assign head_go    = head_valid && head_window_free && !swap_pending && !builder_busy && !snap &&
                      !preload.request && !((kind_r == LOAD_HEAD) && head_same_r && head_match);

  always_comb begin
    job_cfg            = '0;
    job_cfg.code_buf   = job.code_buf;
    job_cfg.code_len   = job.code_len;
    job_cfg.six_spc    = (job.mode == MODE_BOC_DIR);
    job_cfg.boc        = (job.mode == MODE_BOC_DIR);
    job_cfg.sec_code   = job.sec_code;
    job_cfg.sec_len_m1 = job.sec_len_m1;
    job_cfg.chip       = builder_target_r ? cur_chip : nxt_chip;
    job_cfg.sample     = builder_target_r ? cur_sample : nxt_sample;
    job_cfg.sec_index  = SEC_IDX_W'(builder_reduced);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preload.request <= 1'b0;
      preload.cfg     <= '0;
      kind_r          <= LOAD_NONE;
      began_r         <= 1'b0;
      head_same_r     <= 1'b0;
      head_done_r     <= 1'b0;
    end else begin
      preload.request <= 1'b0;
      head_done_r     <= preload.done;

      // A load that has not yet dropped done is not counted as complete
      if (!preload.request && !preload.done) begin
        began_r <= 1'b1;
      end

      // A head window stays valid only while the head never changes
      if (!head_valid || !head_match) begin
        head_same_r <= 1'b0;
      end

      if (snap) begin
        kind_r <= LOAD_NONE;
      end else if (builder_issue) begin
        preload.request <= 1'b1;
        preload.cfg     <= job_cfg;
        kind_r          <= builder_target_r ? LOAD_TARGET : LOAD_NEXT;
        began_r         <= 1'b0;
      end else if (head_go) begin
        preload.request <= 1'b1;
        preload.cfg     <= head_cfg;
        kind_r          <= LOAD_HEAD;
        began_r         <= 1'b0;
        head_same_r     <= 1'b1;
      end else if (preload.swapped) begin
        kind_r <= LOAD_NONE;
      end
    end
  end

  // The head job starts from registers alone, which keeps the code unit's
  // done and the wide window compare off the job queue's shift enables. The
  // copy of done lags its fall only in the cycle of a swap, which
  // swap_pending covers. head_same_r lags the compare by a cycle, in which
  // the head can have changed only by a start, after which the job runs, or
  // by a flush, after which the register file withholds the head.
  assign head_ready   = (kind_r == LOAD_HEAD) && head_same_r && head_valid && began_r &&
                        head_done_r && !swap_pending && !preload.request;
  assign next_ready = (kind_r == LOAD_NEXT) && began_r && preload.done && !preload.request;
  assign target_ready = (kind_r == LOAD_TARGET) && began_r && preload.done && !preload.request;

  // --------------------------------------------------------------------------
  // Swap tracking
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
    end else if (first_pass_tagged) begin
      swap_pending <= 1'b1;
    end else if (preload.swapped) begin
      swap_pending <= 1'b0;
    end
  end

endmodule
