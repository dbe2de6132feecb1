// ============================================================================
// pa_seq.sv : sweep sequencer and sample schedule
// ============================================================================

module pa_seq
  import pa_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          pa_sched_if.sequencer sched0,
          pa_sched_if.sequencer sched1,
          pa_preload_if.control preload,
          pa_pass_if.control    pass,
          pa_job_if.sequencer   jobs
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // Selections captured in the start cycle and the three after it belong to
  // the port's previous time base: the front end applies a start from its
  // next strobe, and a selection follows its strobe by up to two cycles.
  localparam logic [1:0] START_GUARD = 2'd3;
  localparam logic [3:0] ENTRIES = 4'(RESULT_DEPTH);

  // --------------------------------------------------------------------------
  // Selection capture
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] sel;
  logic [  INDEX_W-1:0] sel_index  [NUM_PORTS];
  logic [  COUNT_W-1:0] sel_blanked[NUM_PORTS];
  logic [NUM_PORTS-1:0] start_port;
  logic [          1:0] guard_r    [NUM_PORTS];
  logic [NUM_PORTS-1:0] sel_r;
  logic [NUM_PORTS-1:0] stale_r;
  logic [  INDEX_W-1:0] index_r;
  logic [  COUNT_W-1:0] blanked_r;

  assign sel[0]         = sched0.sel;
  assign sel[1]         = sched1.sel;
  assign sel_index[0]   = sched0.sel_index;
  assign sel_index[1]   = sched1.sel_index;
  assign sel_blanked[0] = sched0.sel_blanked;
  assign sel_blanked[1] = sched1.sel_blanked;

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_capture
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        guard_r[q] <= '0;
        sel_r[q]   <= 1'b0;
        stale_r[q] <= 1'b0;
      end else begin
        if (start_port[q]) begin
          guard_r[q] <= START_GUARD;
        end else if (guard_r[q] != '0) begin
          guard_r[q] <= guard_r[q] - 1'b1;
        end
        sel_r[q]   <= sel[q];
        stale_r[q] <= start_port[q] || (guard_r[q] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Running job
  // --------------------------------------------------------------------------
  pa_job_t                      job_r;
  logic        [     SEQ_W-1:0] seq_r;
  logic        [     SEQ_W-1:0] next_seq_r;
  logic                         ctx_r;
  logic                         busy_r;
  logic        [           3:0] reserved_r;
  logic                         six_spc;
  logic                         sideband;
  logic        [           2:0] periods;
  logic        [          16:0] span_r;
  logic        [INTERVAL_W-1:0] interval_len_r;
  logic        [INTERVAL_W-1:0] interval_last_r;
  logic        [INTERVAL_W-1:0] partial_limit_r;
  logic                         start_go;
  logic                         head_sideband;
  logic                         port_r;
  logic                         data_port_r;
  logic        [     NCO_W-1:0] head_lobe;

  logic                         running;
  logic                         held;
  logic                         reserve;
  logic                         abort_pending;
  logic                         last_job_now;
  logic                         last_job_next;
  logic                         head_window_free;
  logic                         head_ready;
  logic                         next_ready;
  logic                         target_ready;
  logic                         swap_pending;
  logic                         builder_busy;
  logic                         builder_cancel;
  logic                         first_pass_tagged;
  logic                         snap;
  logic                         snap_target;
  logic        [ SEC_IDX_W-1:0] snap_sec;
  logic        [           6:0] snap_distance;
  logic                         grid_load_r;
  pa_festart_t                  start_cfg_r;
  logic                         advance;

  assign six_spc = (job_r.mode == MODE_BOC_DIR);
  assign sideband = (job_r.mode == MODE_BOC_SIDE);
  assign periods = 3'(job_r.periods_m1) + 3'd1;
  assign head_sideband = (jobs.head.mode == MODE_BOC_SIDE);
  assign head_lobe = head_sideband ? jobs.head.lobe : '0;

  assign start_go = jobs.head_valid && !running && !busy_r && (reserved_r < ENTRIES) && head_ready;

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_start_port
    assign start_port[q] = start_go && (jobs.head.port == 1'(q));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_r       <= '0;
      seq_r       <= '0;
      next_seq_r  <= '0;
      ctx_r       <= 1'b1;
      busy_r      <= 1'b0;
      reserved_r  <= '0;
      grid_load_r <= 1'b0;
      port_r      <= 1'b1;
      data_port_r <= 1'b0;
    end else begin
      grid_load_r <= start_go;
      if (grid_load_r) begin
        data_port_r <= port_r;
      end
      if (start_go) begin
        job_r      <= jobs.head;
        port_r     <= jobs.head.port;
        seq_r      <= next_seq_r;
        next_seq_r <= next_seq_r + 1'b1;
        ctx_r      <= !ctx_r;
        busy_r     <= 1'b1;
      end else if (pass.job_end) begin
        busy_r <= 1'b0;
      end
      reserved_r <= reserved_r + 4'(reserve || start_go) - 4'(jobs.result_pop);
    end
  end

  // Interval length N_I = (PERIODS + 1) L spc, by shifts and adds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_r          <= '0;
      interval_len_r  <= '0;
      interval_last_r <= '0;
      partial_limit_r <= '0;
    end else begin
      span_r <= six_spc ? (17'(job_r.code_len) << 2) + (17'(job_r.code_len) << 1) :
                          17'(job_r.code_len) << 1;
      unique case (job_r.periods_m1)
        2'd0: interval_len_r <= INTERVAL_W'(span_r);
        2'd1: interval_len_r <= INTERVAL_W'(span_r) << 1;
        2'd2: interval_len_r <= (INTERVAL_W'(span_r) << 1) + INTERVAL_W'(span_r);
        2'd3: interval_len_r <= INTERVAL_W'(span_r) << 2;
      endcase
      interval_last_r <= interval_len_r - 1'b1;
      partial_limit_r <= interval_len_r - INTERVAL_W'(job_r.npart);
    end
  end

  // --------------------------------------------------------------------------
  // Filter settings, two context slots
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass.context_cfg <= '0;
    end else if (start_go) begin
      pass.context_cfg[!ctx_r].dump_shift <= jobs.head.dump_shift;
      pass.context_cfg[!ctx_r].npart      <= jobs.head.npart;
      pass.context_cfg[!ctx_r].mag_shift  <= jobs.head.mag_shift;
      pass.context_cfg[!ctx_r].excl       <= jobs.head.excl;
    end
  end

  // --------------------------------------------------------------------------
  // Grid
  // --------------------------------------------------------------------------
  logic [   PASS_W-1:0] cur_pass;
  logic                 cur_last;
  logic [   CHIP_W-1:0] cur_chip;
  logic [SUBCHIP_W-1:0] cur_sample;
  logic [    NCO_W-1:0] cur_carr_upper;
  logic [    NCO_W-1:0] cur_carr_lower;
  logic [    NCO_W-1:0] cur_rate;
  logic                 nxt_valid;
  logic [   CHIP_W-1:0] nxt_chip;
  logic [SUBCHIP_W-1:0] nxt_sample;
  logic [    NCO_W-1:0] nxt_carr_upper;
  logic [    NCO_W-1:0] nxt_rate;

  pa_seq_grid u_grid (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (job_r),
      .six_spc       (six_spc),
      .sideband      (sideband),
      .load          (grid_load_r),
      .load_rate     (start_cfg_r.words.rate),
      .advance       (advance),
      .cur_pass      (cur_pass),
      .cur_last      (cur_last),
      .cur_chip      (cur_chip),
      .cur_sample    (cur_sample),
      .cur_carr_upper(cur_carr_upper),
      .cur_carr_lower(cur_carr_lower),
      .cur_rate      (cur_rate),
      .nxt_valid     (nxt_valid),
      .nxt_chip      (nxt_chip),
      .nxt_sample    (nxt_sample),
      .nxt_carr_upper(nxt_carr_upper),
      .nxt_rate      (nxt_rate)
  );

  // --------------------------------------------------------------------------
  // Schedule
  // --------------------------------------------------------------------------
  logic        job_sel;
  logic        job_port;
  pa_tag_t     job_tag;
  logic        job_retune;
  pa_retune_t  job_words;
  logic        record_push;
  pa_passrec_t record;

  // The job's port is held three times, so that no copy has a large fan-out
  // on a control path. The port register feeds the status outputs alone, a
  // copy steers the selection flags, and a second copy the wide index and
  // count choices. The first copy resets to the other port, which no
  // selection reads before a start, and the second follows it a cycle after
  // the start, well before the first selection, so that synthesis cannot join
  // any two of them.
  assign job_port = port_r;
  assign job_sel  = running && sel_r[job_port] && !stale_r[job_port];

  // The job port's index and count are chosen before their registers, so
  // that the count difference of a record starts from flops. The choice
  // follows the new port from the second cycle after a start, and the
  // selections before the fifth are stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_r   <= '0;
      blanked_r <= '0;
    end else if (sel[data_port_r]) begin
      index_r   <= sel_index[data_port_r];
      blanked_r <= sel_blanked[data_port_r];
    end
  end

  pa_seq_schedule u_schedule (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start_go),
      .start_sec        (jobs.head.sec_start),
      .job              (job_r),
      .job_seq          (seq_r),
      .job_ctx          (ctx_r),
      .sideband         (sideband),
      .periods          (periods),
      .interval_last    (interval_last_r),
      .partial_limit    (partial_limit_r),
      .cur_pass         (cur_pass),
      .cur_last         (cur_last),
      .cur_carr_upper   (cur_carr_upper),
      .cur_carr_lower   (cur_carr_lower),
      .cur_rate         (cur_rate),
      .nxt_valid        (nxt_valid),
      .nxt_carr_upper   (nxt_carr_upper),
      .nxt_rate         (nxt_rate),
      .advance          (advance),
      .job_sel          (job_sel),
      .job_index        (index_r),
      .job_blanked      (blanked_r),
      .job_tag          (job_tag),
      .job_retune       (job_retune),
      .job_words        (job_words),
      .record_push      (record_push),
      .record           (record),
      .reserve_ok       (reserved_r < ENTRIES),
      .reserve          (reserve),
      .abort            (jobs.abort),
      .abort_pending    (abort_pending),
      .next_ready       (next_ready),
      .target_ready     (target_ready),
      .swap_pending     (swap_pending),
      .builder_busy     (builder_busy),
      .first_pass_tagged(first_pass_tagged),
      .snap             (snap),
      .snap_target      (snap_target),
      .snap_sec         (snap_sec),
      .snap_distance    (snap_distance),
      .builder_cancel   (builder_cancel),
      .head_window_free (head_window_free),
      .running          (running),
      .held             (held),
      .last_job_now     (last_job_now),
      .last_job_next    (last_job_next)
  );

  // --------------------------------------------------------------------------
  // Windows
  // --------------------------------------------------------------------------
  pa_seq_preload u_preload (
      .clk              (clk),
      .rst_n            (rst_n),
      .head_valid       (jobs.head_valid),
      .head             (jobs.head),
      .head_window_free (head_window_free),
      .job              (job_r),
      .periods          (periods),
      .cur_chip         (cur_chip),
      .cur_sample       (cur_sample),
      .nxt_chip         (nxt_chip),
      .nxt_sample       (nxt_sample),
      .snap             (snap),
      .snap_target      (snap_target),
      .snap_sec         (snap_sec),
      .snap_distance    (snap_distance),
      .builder_cancel   (builder_cancel),
      .builder_busy     (builder_busy),
      .first_pass_tagged(first_pass_tagged),
      .swap_pending     (swap_pending),
      .head_ready       (head_ready),
      .next_ready       (next_ready),
      .target_ready     (target_ready),
      .preload          (preload)
  );

  // --------------------------------------------------------------------------
  // Answers, two cycles after each selection
  // --------------------------------------------------------------------------
  logic       [NUM_PORTS-1:0] tag_valid_r;
  pa_tag_t                    tag_r       [NUM_PORTS];
  logic       [NUM_PORTS-1:0] retune_r;
  pa_retune_t                 words_r;
  logic       [NUM_PORTS-1:0] start_r;

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_answer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tag_valid_r[q] <= 1'b0;
        tag_r[q]       <= '0;
        retune_r[q]    <= 1'b0;
        start_r[q]     <= 1'b0;
      end else begin
        tag_valid_r[q] <= sel_r[q];
        tag_r[q]       <= (job_sel && (job_port == 1'(q))) ? job_tag : '0;
        retune_r[q]    <= job_sel && (job_port == 1'(q)) && job_retune;
        start_r[q]     <= start_port[q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_r           <= '0;
      start_cfg_r       <= '0;
      pass.record_valid <= 1'b0;
      pass.record       <= '0;
    end else begin
      if (job_sel && job_retune) begin
        words_r <= job_words;
      end
      if (start_go) begin
        start_cfg_r.words.carr <= split_add(jobs.head.carr_start, head_lobe, 1'b0);
        start_cfg_r.words.rate <= split_add(jobs.head.rate, jobs.head.cdopp_start, 1'b0);
        start_cfg_r.presum_log2 <= jobs.head.presum_log2;
        start_cfg_r.tap_bank <= jobs.head.tap_bank;
        start_cfg_r.out_shift <= jobs.head.out_shift;
      end
      pass.record_valid <= record_push;
      if (record_push) begin
        pass.record <= record;
      end
    end
  end

  assign sched0.tag_valid = tag_valid_r[0];
  assign sched0.tag = tag_r[0];
  assign sched0.retune = retune_r[0];
  assign sched0.retune_words = words_r;
  assign sched0.start = start_r[0];
  assign sched0.start_cfg = start_cfg_r;
  assign sched1.tag_valid = tag_valid_r[1];
  assign sched1.tag = tag_r[1];
  assign sched1.retune = retune_r[1];
  assign sched1.retune_words = words_r;
  assign sched1.start = start_r[1];
  assign sched1.start_cfg = start_cfg_r;

  // --------------------------------------------------------------------------
  // Queue, abort and status
  // --------------------------------------------------------------------------
  assign jobs.start = start_go;
  assign jobs.abort_allowed = running && !abort_pending && !last_job_now &&
                              !(sel[job_port] && last_job_next);
  assign jobs.running_seq = seq_r;
  assign jobs.running = running;
  assign jobs.held = held;
  assign jobs.running_port = job_r.port;
  assign jobs.reserved = reserved_r;
  assign jobs.busy = busy_r;
  assign jobs.busy_code_buf = job_r.code_buf;
  assign jobs.busy_port = job_r.port;
  assign jobs.busy_tap_bank = job_r.tap_bank;

endmodule
