// ============================================================================
// pa_trk_stamp_formal.sv : command stamps of a lane against block numbers
// ============================================================================

module pa_trk_stamp_formal
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lane schedule and configuration, free
    input logic                             proc,
    input logic             [   PAIR_W-1:0] index,
    input logic             [  BLOCK_W-1:0] block,
    input pa_trk_pair_t                     pair,
    input logic                             gap,
    input logic             [    GAP_W-1:0] gap_cycle,
    input logic                             load,
    input logic             [CHANNEL_W-1:0] load_channel,
    input logic                             load_port,
    input logic             [  COUNT_W-1:0] load_start_sample,
    input pa_trk_lane_cfg_t                 load_cfg,
    input logic                             restore_fresh,

    // Filling block and commands
    input logic        fill_step,
    input logic        cmd_valid,
    input pa_trk_cmd_e cmd
);

  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // A distance in blocks from a command's stamp to a load is kept plus one,
  // so that a command stamped one block after the next load starts at 0.
  localparam logic [AGE_W-1:0] DUE_AGE = AGE_W'(2);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Blocks
  // --------------------------------------------------------------------------
  // The channel is loaded once for every block, in order. A command is
  // stamped with the filling block, which lies from one block before the
  // next load's block to one after it: a slot 0 channel is loaded for block
  // b while b fills, a channel of a later slot while b + 1 fills. Both
  // start anywhere, so the block number and the 4-bit stamp wrap within the
  // proof.
  logic [BLOCK_W-1:0] next_block;
  logic [BLOCK_W-1:0] filling;
  logic [BLOCK_W-1:0] lead;

  always_ff @(posedge clk) begin
    if (load) begin
      next_block <= next_block + 1'b1;
    end
    if (fill_step) begin
      filling <= filling + 1'b1;
    end
  end

  assign lead = filling - next_block;

  // A load needs its block filled or filling.
  always_comb begin
    assume (lead == '1 || lead == '0 || lead == BLOCK_W'(1));
    if (load) assume (lead == '0 || lead == BLOCK_W'(1));
  end

  // --------------------------------------------------------------------------
  // Run and commit rows
  // --------------------------------------------------------------------------
  // As the channel memory keeps them, with 4-bit stamps.
  pa_trk_run_t               run;
  logic                      commit_valid;
  logic        [STAMP_W-1:0] commit_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run          <= '0;
      commit_valid <= 1'b0;
      commit_stamp <= '0;
    end else if (cmd_valid) begin
      case (cmd)
        CMD_START: begin
          run.start_gen   <= !run.start_gen;
          run.start_stamp <= filling[STAMP_W-1:0];
          run.stop_valid  <= 1'b0;
          commit_valid    <= 1'b0;
        end
        CMD_STOP: begin
          run.stop_valid <= 1'b1;
          run.stop_stamp <= filling[STAMP_W-1:0];
        end
        CMD_COMMIT: begin
          commit_valid <= 1'b1;
          commit_stamp <= filling[STAMP_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Lane control
  // --------------------------------------------------------------------------
  logic                             start;
  logic                             commit_now;
  logic                             commit_pend;
  pa_trk_lane_cfg_t                 cfg;
  logic             [CHANNEL_W-1:0] channel;
  pa_trk_chstate_e                  chstate;
  logic                             start_gen;
  logic                             active;
  logic                             armed;
  logic                             settled;
  logic                             step;
  pa_trk_sample_t                   sample;
  logic             [  COUNT_W-1:0] sample_index;
  logic                             fetch_open;
  logic                             fetch_close;
  logic                             started;
  logic                             missed;

  // The lane writes its state back and reads it again at the next load, so
  // the restored state is the lane's own.
  pa_trk_lane_ctrl u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .proc             (proc),
      .index            (index),
      .block            (block),
      .pair             (pair),
      .gap              (gap),
      .gap_cycle        (gap_cycle),
      .load             (load),
      .load_channel     (load_channel),
      .load_block       (next_block),
      .load_port        (load_port),
      .load_start_sample(load_start_sample),
      .load_cfg         (load_cfg),
      .load_run         (run),
      .load_commit_valid(commit_valid),
      .load_commit_stamp(commit_stamp),
      .restore_chstate  (chstate),
      .restore_start_gen(start_gen),
      .restore_fresh    (restore_fresh),
      .start            (start),
      .commit_now       (commit_now),
      .commit_pend      (commit_pend),
      .cfg              (cfg),
      .channel          (channel),
      .chstate          (chstate),
      .start_gen        (start_gen),
      .active           (active),
      .armed            (armed),
      .settled          (settled),
      .step             (step),
      .sample           (sample),
      .sample_index     (sample_index),
      .fetch_open       (fetch_open),
      .fetch_close      (fetch_close),
      .started          (started),
      .missed           (missed)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // A command stamped k takes effect for block k + 1 and later. A START
  // needs (S - 256 (k + 2)) mod 2^32 < 2^31. Ages are counted in whole
  // blocks from the full stamp, never from its 4 bits.
  function automatic logic [AGE_W-1:0] age_at_accept(input logic [BLOCK_W-1:0] next,
                                                     input logic [BLOCK_W-1:0] stamp);
    return AGE_W'(next - stamp + 1'b1);
  endfunction

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? age : age + 1'b1;
  endfunction

  function automatic logic window_missed(input logic [COUNT_W-1:0] start_sample,
                                         input logic [BLOCK_W-1:0] stamp);
    logic [COUNT_W-1:0] offset;
    offset = start_sample - {stamp + BLOCK_W'(2), PAIR_W'(0)};
    return offset >= 32'h8000_0000;
  endfunction

  logic               start_pending;
  logic [BLOCK_W-1:0] start_block;
  logic [  AGE_W-1:0] start_age;
  logic               stop_valid;
  logic [  AGE_W-1:0] stop_age;
  logic               commit_kept;
  logic [  AGE_W-1:0] commit_age;

  logic               start_due;
  logic               stop_due;
  logic               commit_due;
  logic               expect_start;

  assign start_due    = start_age >= DUE_AGE;
  assign stop_due     = stop_valid && stop_age >= DUE_AGE;
  assign commit_due   = commit_kept && commit_age >= DUE_AGE;
  assign expect_start = start_pending && start_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending <= 1'b0;
      start_age     <= AGE_MAX;
      stop_valid    <= 1'b0;
      stop_age      <= AGE_MAX;
      commit_kept   <= 1'b0;
      commit_age    <= AGE_MAX;
    end else begin
      if (load) begin
        start_age  <= age_step(start_age);
        stop_age   <= age_step(stop_age);
        commit_age <= age_step(commit_age);
        if (expect_start) start_pending <= 1'b0;
      end
      if (cmd_valid && cmd == CMD_START) begin
        start_pending <= 1'b1;
        start_block   <= filling;
        start_age     <= age_at_accept(next_block + BLOCK_W'(load), filling);
        stop_valid    <= 1'b0;
        commit_kept   <= 1'b0;
      end
      if (cmd_valid && cmd == CMD_STOP) begin
        stop_valid <= 1'b1;
        stop_age   <= age_at_accept(next_block + BLOCK_W'(load), filling);
      end
      if (cmd_valid && cmd == CMD_COMMIT) begin
        commit_kept <= 1'b1;
        commit_age  <= age_at_accept(next_block + BLOCK_W'(load), filling);
      end
    end
  end

  // ---- Commands that the channel states allow ----
  // A START is accepted only in IDLE or MISSED, so never while an earlier
  // START or a STOP waits for its block.
  always_comb begin
    if (rst_n && cmd_valid && cmd == CMD_START) begin
      assume (!start_pending);
      assume (!(stop_valid && !stop_due));
    end
    if (rst_n && cmd_valid) assume (cmd inside {CMD_START, CMD_STOP, CMD_COMMIT});
  end

  // --------------------------------------------------------------------------
  // Proved properties
  // --------------------------------------------------------------------------
  logic            loaded;
  logic            loaded_start;
  logic            loaded_stop;
  logic            loaded_missed;
  pa_trk_chstate_e loaded_from;

  always_ff @(posedge clk) begin
    loaded        <= rst_n && load;
    loaded_start  <= expect_start;
    loaded_stop   <= stop_due;
    loaded_missed <= window_missed(load_start_sample, start_block);
    loaded_from   <= chstate;
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      // Due test of each command
      if (load) begin
        assert (start == expect_start);
        if (commit_now || commit_pend) assert (commit_due);
        if (commit_due && commit_age == DUE_AGE && !stop_due && (expect_start || active)) begin
          assert (commit_now || commit_pend);
        end
      end

      // START window, and STOP
      if (loaded) begin
        assert (missed == (loaded_start && loaded_missed));
        if (loaded_stop) begin
          assert (chstate == CH_IDLE);
        end else if (loaded_start) begin
          assert (chstate == (loaded_missed ? CH_MISSED : CH_ARMED));
        end else begin
          assert (chstate == loaded_from);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction helpers
  // --------------------------------------------------------------------------
  always_comb begin
    if (!first_cycle && rst_n) begin
      assert (start_pending == (run.start_gen != start_gen));
      if (start_pending) begin
        assert (run.start_stamp == start_block[STAMP_W-1:0]);
        assert (next_block - start_block + 1'b1 == BLOCK_W'(start_age));
        assert (filling - start_block <= BLOCK_W'(DUE_AGE));
        assert (start_age <= DUE_AGE);
        if (stop_valid) assert (stop_age <= start_age);
        if (commit_kept) assert (commit_age <= start_age);
      end
      assert (run.stop_valid == stop_valid);
      if (stop_valid && stop_age != AGE_MAX) begin
        assert (run.stop_stamp == STAMP_W'(next_block + 1'b1 - stop_age));
      end
      if (stop_valid && stop_age > DUE_AGE) assert (chstate == CH_IDLE);
      assert (commit_valid == commit_kept);
      if (commit_kept && commit_age != AGE_MAX) begin
        assert (commit_stamp == STAMP_W'(next_block + 1'b1 - commit_age));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wraps and window edges
  // --------------------------------------------------------------------------
  logic [COUNT_W-1:0] window_offset;

  assign window_offset = load_start_sample - {start_block + BLOCK_W'(2), PAIR_W'(0)};

  always_ff @(posedge clk) begin
    if (!first_cycle && rst_n && load) begin
      cover (start && start_block == '1);
      cover (start && start_block[STAMP_W-1:0] == '1 && next_block[STAMP_W-1:0] == '0);
      cover (start && window_offset == '0);
      cover (start && window_offset == '1);
      cover (start && window_offset == 32'h7FFF_FFFF);
      cover (start && window_offset == 32'h8000_0000);
      cover (start && load_start_sample < 32'h100 && start_block == '1);
      cover (commit_now && commit_stamp == '1 && next_block == '0);
      cover (commit_pend && commit_age == DUE_AGE);
    end
  end

endmodule
