// ============================================================================
// pa_frontend.sv : blanking, wipe-off, pre-sum, resampler and FIR
// ============================================================================

module pa_frontend
  import pa_pkg::*;
#(
    parameter bit BLANKING_EN = 1'b1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               adc_valid,
    input logic signed         [SAMPLE_W-1:0] adc_i,
    input logic signed         [SAMPLE_W-1:0] adc_q,
          pa_sched_if.frontend                sched,
          pa_fecfg_if.frontend                cfg,
          pa_sample_if.source                 samples
);

  // 32 taps, up to three newer pre-summed samples written before a request
  // reads its last pair, and margin for the samples of one queued request.
  localparam int LINE_DEPTH = 40;
  localparam int SLOT_W = $clog2(LINE_DEPTH);
  localparam int HIST_W = TAP_IDX_W;
  localparam int QUEUE_DEPTH = 2;

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(LINE_DEPTH - 1);
  localparam logic [HIST_W-1:0] HIST_MAX = '1;

  // --------------------------------------------------------------------------
  // Input register and index
  // --------------------------------------------------------------------------
  logic                       in_valid;
  logic signed [SAMPLE_W-1:0] in_i;
  logic signed [SAMPLE_W-1:0] in_q;
  logic        [ INDEX_W-1:0] in_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= adc_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_i <= adc_i;
    in_q <= adc_q;
  end

  pa_index_counter #(
      .WIDTH(INDEX_W),
      .LOW_W(INDEX_W / 2)
  ) u_index_counter (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(in_valid),
      .count (in_index)
  );

  // --------------------------------------------------------------------------
  // Job start
  // --------------------------------------------------------------------------
  // The start resets the phases, the group and the history at once. The job's
  // first input sample is the strobe in the start cycle or the first later
  // one, and an earlier strobe still in the input stage loses its step.
  logic [1:0] presum_log2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presum_log2 <= '0;
    end else if (sched.start) begin
      presum_log2 <= sched.start_cfg.presum_log2;
    end
  end

  // --------------------------------------------------------------------------
  // Pre-sum groups, history depth and delay-line slot
  // --------------------------------------------------------------------------
  logic [       2:0] group_pos;
  logic [       2:0] group_size_m1;
  logic              group_first;
  logic              group_last;
  logic [HIST_W-1:0] history;
  logic [SLOT_W-1:0] slot;

  assign group_size_m1 = 3'((4'd1 << presum_log2) - 4'd1);
  assign group_first   = group_pos == '0;
  assign group_last    = group_pos == group_size_m1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_pos <= '0;
      history   <= '0;
    end else if (sched.start) begin
      group_pos <= '0;
      history   <= '0;
    end else if (in_valid) begin
      group_pos <= group_last ? '0 : group_pos + 1'b1;
      if (group_last && history != HIST_MAX) begin
        history <= history + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else if (in_valid && group_last) begin
      slot <= (slot == LAST_SLOT) ? '0 : slot + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Blanking
  // --------------------------------------------------------------------------
  logic               blank;
  logic [COUNT_W-1:0] blank_count;
  logic [COUNT_W-1:0] blank_count_next;

  if (BLANKING_EN) begin : g_blanking
    pa_blanker u_blanker (
        .clk         (clk),
        .rst_n       (rst_n),
        .blank_cfg   (cfg.blank_cfg),
        .sample_valid(in_valid),
        .sample_i    (in_i),
        .sample_q    (in_q),
        .blank       (blank),
        .count       (blank_count),
        .count_next  (blank_count_next)
    );
  end else begin : g_no_blanking
    assign blank            = 1'b0;
    assign blank_count      = '0;
    assign blank_count_next = '0;
  end

  assign cfg.blank_count = blank_count;

  // --------------------------------------------------------------------------
  // Selection handshake
  // --------------------------------------------------------------------------
  // A selection whose answer is still due when a job starts belongs before the
  // job. Its answer is dropped, or loses to the start's words in the start
  // cycle, and a selection found in the start cycle is not pulsed.
  logic               select;
  logic               sel;
  logic               sel_wait;
  logic               sel_due;
  logic [INDEX_W-1:0] sel_index;
  logic [COUNT_W-1:0] sel_blanked;
  logic [ SLOT_W-1:0] sel_slot;
  logic [ HIST_W-1:0] sel_history;
  logic               answer;
  logic               retune;
  logic               request_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel      <= 1'b0;
      sel_wait <= 1'b0;
      sel_due  <= 1'b0;
    end else begin
      sel      <= select && !sched.start;
      sel_wait <= sel && !sched.start;
      sel_due  <= sel_wait && !sched.start;
    end
  end

  // The selection fields are loaded at every strobe, which keeps the carry
  // off their enables. They hold until the answer, which comes before the
  // next strobe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_index   <= '0;
      sel_blanked <= '0;
      sel_slot    <= '0;
      sel_history <= '0;
    end else if (in_valid) begin
      sel_index   <= in_index;
      sel_blanked <= blank_count_next;
      sel_slot    <= slot;
      sel_history <= history;
    end
  end

  assign sched.sel         = sel;
  assign sched.sel_index   = sel_index;
  assign sched.sel_blanked = sel_blanked;

  assign answer            = sel_due && sched.tag_valid;
  assign retune            = answer && sched.retune;
  assign request_valid     = answer && (sched.tag.use_sample || sched.tag.end_token);

  // --------------------------------------------------------------------------
  // Carrier NCO and resampler NCO
  // --------------------------------------------------------------------------
  logic signed [WIPE_W-1:0] cosine;
  logic signed [WIPE_W-1:0] sine;

  pa_carrier_nco u_carrier_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (in_valid),
      .start      (sched.start),
      .start_word (sched.start_cfg.words.carr),
      .retune     (retune),
      .retune_word(sched.retune_words.carr),
      .cosine     (cosine),
      .sine       (sine)
  );

  pa_resampler u_resampler (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (in_valid && group_last),
      .start      (sched.start),
      .start_word (sched.start_cfg.words.rate),
      .retune     (retune),
      .retune_word(sched.retune_words.rate),
      .select     (select)
  );

  // --------------------------------------------------------------------------
  // Wipe-off and pre-sum
  // --------------------------------------------------------------------------
  logic                       rotate_valid;
  logic signed [SAMPLE_W-1:0] rotate_i;
  logic signed [SAMPLE_W-1:0] rotate_q;
  logic                       rotate_first;
  logic                       rotate_last;
  logic        [  SLOT_W-1:0] rotate_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_valid <= 1'b0;
    end else begin
      rotate_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rotate_i     <= blank ? SAMPLE_W'(0) : in_i;
      rotate_q     <= blank ? SAMPLE_W'(0) : in_q;
      rotate_first <= group_first;
      rotate_last  <= group_last;
      rotate_slot  <= slot;
    end
  end

  logic                     wiped_valid;
  logic signed [WIPE_W-1:0] wiped_i;
  logic signed [WIPE_W-1:0] wiped_q;
  logic                     wiped_first;
  logic                     wiped_last;
  logic        [SLOT_W-1:0] wiped_slot;

  pa_wipeoff #(
      .SLOT_W(SLOT_W)
  ) u_wipeoff (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rotate_valid),
      .in_i     (rotate_i),
      .in_q     (rotate_q),
      .in_first (rotate_first),
      .in_last  (rotate_last),
      .in_slot  (rotate_slot),
      .cosine   (cosine),
      .sine     (sine),
      .out_valid(wiped_valid),
      .out_i    (wiped_i),
      .out_q    (wiped_q),
      .out_first(wiped_first),
      .out_last (wiped_last),
      .out_slot (wiped_slot)
  );

  logic                       sum_valid;
  logic signed [PRESUM_W-1:0] sum_i;
  logic signed [PRESUM_W-1:0] sum_q;
  logic        [  SLOT_W-1:0] sum_slot;

  pa_presum #(
      .SLOT_W(SLOT_W)
  ) u_presum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wiped_valid),
      .in_i     (wiped_i),
      .in_q     (wiped_q),
      .in_first (wiped_first),
      .in_last  (wiped_last),
      .in_slot  (wiped_slot),
      .sum_valid(sum_valid),
      .sum_i    (sum_i),
      .sum_q    (sum_q),
      .sum_slot (sum_slot)
  );

  // --------------------------------------------------------------------------
  // FIR
  // --------------------------------------------------------------------------
  pa_fir #(
      .LINE_DEPTH (LINE_DEPTH),
      .HIST_W     (HIST_W),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_fir (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_write     (sum_valid),
      .line_slot      (sum_slot),
      .line_i         (sum_i),
      .line_q         (sum_q),
      .request_valid  (request_valid),
      .request_slot   (sel_slot),
      .request_history(sel_history),
      .request_tag    (sched.tag),
      .start          (sched.start),
      .start_bank     (sched.start_cfg.tap_bank),
      .start_shift    (sched.start_cfg.out_shift),
      .taps           (cfg.taps),
      .ntaps_m1       (cfg.ntaps_m1),
      .out_valid      (samples.valid),
      .out_sample     (samples.sample)
  );

endmodule
