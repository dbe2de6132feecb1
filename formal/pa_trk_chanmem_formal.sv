// ============================================================================
// pa_trk_chanmem_formal.sv : state write-back and whole commit row proof
// ============================================================================

module pa_trk_chanmem_formal
  import pa_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic               gap_go,
    input logic [BLOCK_W-1:0] load_block,

    // Lanes
    input logic [GROUP_LANES-1:0][STATE_W-1:0] lane_state,
    input logic [GROUP_LANES-1:0]              lane_started,
    input logic [GROUP_LANES-1:0]              lane_missed,

    // Configuration port and commands, free
    input logic                           req,
    input logic                           write,
    input logic                           fetch,
    input logic          [GROUP_CH_W-1:0] channel,
    input logic          [CFG_WORD_W-1:0] word,
    input logic          [          31:0] wdata,
    input logic                           cmd_valid,
    input pa_trk_cmd_e                    cmd,
    input logic          [GROUP_CH_W-1:0] cmd_channel,
    input logic          [   STAMP_W-1:0] cmd_stamp,
    input pa_trk_words_t                  cmd_words
);

  localparam int MACRO_W = 46;
  localparam int STATE_COLUMNS = STATE_ROW_W / MACRO_W;
  localparam int COMMIT_ROW_W = STAMP_W + $bits(pa_trk_words_t);
  localparam int COMMIT_COLUMNS = (COMMIT_ROW_W + MACRO_W - 1) / MACRO_W;
  localparam int LANE_SEL_W = $clog2(GROUP_LANES);

  localparam logic [GAP_W-1:0] LAST_GAP_CYCLE = GAP_W'(GAP_CYCLES - 1);

  if (STATE_COLUMNS * MACRO_W != STATE_ROW_W) begin : g_width_check
    $error("pa_trk_chanmem_formal: state rows are taken as whole macro columns");
  end

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Schedule
  // --------------------------------------------------------------------------
  // Gaps of GAP_CYCLES cycles in slot order, as the sample input makes them.
  // The first gap after reset loads slot 0 and writes nothing back. The
  // cycles between gaps are left free, down to one.
  logic              in_gap;
  logic [ GAP_W-1:0] gap_cycle;
  logic              write_back;
  logic [SLOT_W-1:0] wb_slot;
  logic [SLOT_W-1:0] load_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_gap     <= 1'b1;
      gap_cycle  <= '0;
      write_back <= 1'b0;
      wb_slot    <= '0;
      load_slot  <= '0;
    end else if (in_gap) begin
      if (gap_cycle == LAST_GAP_CYCLE) begin
        in_gap <= 1'b0;
      end else begin
        gap_cycle <= gap_cycle + 1'b1;
      end
    end else if (gap_go) begin
      in_gap     <= 1'b1;
      gap_cycle  <= '0;
      write_back <= 1'b1;
      wb_slot    <= load_slot;
      load_slot  <= load_slot + 1'b1;
    end
  end

  pa_trk_sched_if sched ();

  assign sched.count      = '0;
  assign sched.rate_error = 1'b0;
  assign sched.proc       = !in_gap;
  assign sched.slot       = wb_slot;
  assign sched.index      = '0;
  assign sched.block      = '0;
  assign sched.pair       = '0;
  assign sched.gap        = in_gap;
  assign sched.gap_cycle  = gap_cycle;
  assign sched.write_back = write_back;
  assign sched.wb_slot    = wb_slot;
  assign sched.load_slot  = load_slot;
  assign sched.load_block = load_block;
  assign sched.done       = 1'b0;
  assign sched.done_block = '0;

  // --------------------------------------------------------------------------
  // Channel memory
  // --------------------------------------------------------------------------
  pa_trk_chan_if chans[GROUP_LANES] ();
  pa_trk_cfg_if cfg ();

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
    assign chans[lane].state   = lane_state[lane];
    assign chans[lane].started = lane_started[lane];
    assign chans[lane].missed  = lane_missed[lane];
  end

  assign cfg.req         = req;
  assign cfg.write       = write;
  assign cfg.fetch       = fetch;
  assign cfg.channel     = channel;
  assign cfg.word        = word;
  assign cfg.wdata       = wdata;
  assign cfg.cmd_valid   = cmd_valid;
  assign cfg.cmd         = cmd;
  assign cfg.cmd_channel = cmd_channel;
  assign cfg.cmd_stamp   = cmd_stamp;
  assign cfg.cmd_words   = cmd_words;

  pa_trk_chanmem #(
      .GROUP(0)
  ) u_chanmem (
      .clk  (clk),
      .rst_n(rst_n),
      .sched(sched),
      .chans(chans),
      .cfg  (cfg)
  );

  // --------------------------------------------------------------------------
  // Tracked channel
  // --------------------------------------------------------------------------
  // Any one channel of the group, held from the start.
  logic [GROUP_CH_W-1:0] tracked;
  logic [LANE_SEL_W-1:0] tracked_lane;
  logic [    SLOT_W-1:0] tracked_slot;

  always_ff @(posedge clk) begin
    tracked <= tracked;
  end

  assign tracked_lane = tracked[GROUP_CH_W-1:SLOT_W];
  assign tracked_slot = tracked[SLOT_W-1:0];

  // Its swap cycles, from the schedule constants
  logic write_row0;
  logic write_row1;
  logic read_last;
  logic load_cycle;

  assign write_row0 = in_gap && write_back && wb_slot == tracked_slot &&
      gap_cycle == GAP_W'(GAP_WRITE) + GAP_W'(2 * tracked_lane);
  assign write_row1 = in_gap && write_back && wb_slot == tracked_slot &&
      gap_cycle == GAP_W'(GAP_WRITE + 1) + GAP_W'(2 * tracked_lane);
  assign read_last = in_gap && load_slot == tracked_slot &&
      gap_cycle == GAP_W'(GAP_READ + 1) + GAP_W'(2 * tracked_lane);
  assign load_cycle = in_gap && load_slot == tracked_slot &&
      gap_cycle == GAP_W'(GAP_LOAD) + GAP_W'(2 * tracked_lane);

  // ---- Written-back state ----
  logic [STATE_ROW_W-1:0] written_row0;
  logic [STATE_ROW_W-1:0] written_row1;
  logic                   written;
  logic                   stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 1'b0;
      stale   <= 1'b0;
    end else begin
      if (write_row0) begin
        written_row0 <= lane_state[tracked_lane][STATE_ROW_W-1:0];
      end
      if (write_row1) begin
        written_row1 <= lane_state[tracked_lane][STATE_W-1:STATE_ROW_W];
        written      <= 1'b1;
        stale        <= 1'b0;
      end
      if (load_cycle) begin
        stale <= 1'b1;
      end
    end
  end

  // ---- Commands ----
  // The commit as the channel holds it, and as it stood when the channel's
  // rows were last read. A command in the read cycle or later is stamped
  // with a block that this load does not apply.
  pa_trk_commit_t commit;
  pa_trk_commit_t commit_read;
  logic           commit_row_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit             <= '0;
      commit_row_written <= 1'b0;
    end else if (cmd_valid && cmd_channel == tracked) begin
      if (cmd == CMD_START) begin
        commit.valid <= 1'b0;
      end
      if (cmd == CMD_COMMIT) begin
        commit             <= '{valid: 1'b1, stamp: cmd_stamp, words: cmd_words};
        commit_row_written <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_last) begin
      commit_read <= commit;
    end
  end

  // --------------------------------------------------------------------------
  // Proved properties
  // --------------------------------------------------------------------------
  logic           [GROUP_LANES-1:0]                load;
  logic           [GROUP_LANES-1:0][CHANNEL_W-1:0] load_channel;
  logic           [GROUP_LANES-1:0]                load_state_valid;
  logic           [GROUP_LANES-1:0][  STATE_W-1:0] load_state;
  pa_trk_commit_t [GROUP_LANES-1:0]                load_commit;
  logic           [ GROUP_CH_W-1:0]                state_read_row;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_load
    assign load[lane]             = chans[lane].load;
    assign load_channel[lane]     = chans[lane].load_channel;
    assign load_state_valid[lane] = chans[lane].load_state_valid;
    assign load_state[lane]       = chans[lane].load_state;
    assign load_commit[lane]      = chans[lane].load_commit;
  end

  assign state_read_row = u_chanmem.lane_read_addr_q[GROUP_CH_W:1];

  always_comb begin
    if (!first_cycle && rst_n) begin
      // The tracked lane loads the tracked channel exactly in its load cycle.
      assert (load[tracked_lane] == (in_gap && gap_cycle == GAP_W'(GAP_LOAD) +
                                     GAP_W'(2 * tracked_lane)));
      if (load_cycle) begin
        assert (load_channel[tracked_lane][GROUP_CH_W-1:0] == tracked);

        // State of the last write-back, or none
        assert (load_state_valid[tracked_lane] == written);
        if (written) begin
          assert (load_state[tracked_lane] == {written_row1, written_row0});
        end else begin
          assert (load_state[tracked_lane] == '0);
        end

        // Commit row whole, from one commit
        assert (load_commit[tracked_lane] == (commit_read.valid ? commit_read : '0));
      end

      // The state rows are never read between a load and the write-back.
      if (u_chanmem.swap_read_q && state_read_row == tracked) assert (!stale);

      // A commit is written as one row in its own cycle.
      if (cmd_valid && cmd == CMD_COMMIT) begin
        assert (u_chanmem.commit_write);
        assert (u_chanmem.commit_wdata == {cmd_stamp, cmd_words});
      end
      if (u_chanmem.commit_write) assert (cmd_valid && cmd == CMD_COMMIT);
    end
  end

  // --------------------------------------------------------------------------
  // Induction helpers
  // --------------------------------------------------------------------------
  logic [STATE_ROW_W-1:0] stored_row0;
  logic [STATE_ROW_W-1:0] stored_row1;
  logic [COMMIT_COLUMNS*MACRO_W-1:0] stored_commit;

  for (genvar column = 0; column < STATE_COLUMNS; column++) begin : g_state_column
    assign stored_row0[column*MACRO_W+:MACRO_W] =
        u_chanmem.u_state.g_macros.g_column[column].u_macro.mem[{
      tracked, 1'b0
    }];
    assign stored_row1[column*MACRO_W+:MACRO_W] =
        u_chanmem.u_state.g_macros.g_column[column].u_macro.mem[{
      tracked, 1'b1
    }];
  end

  for (genvar column = 0; column < COMMIT_COLUMNS; column++) begin : g_commit_column
    assign stored_commit[column*MACRO_W+:MACRO_W] =
        u_chanmem.u_commit.g_macros.g_column[column].u_macro.mem[{
      1'b0, tracked
    }];
  end

  always_comb begin
    if (!first_cycle && rst_n) begin
      if (write_back)
        assert (load_slot == wb_slot + 1'b1);
        else assert (load_slot == '0);
      assert (u_chanmem.state_valid_q[tracked] == written);
      if (stale) begin
        assert ((load_slot == tracked_slot && !(in_gap && gap_cycle <=
                 GAP_W'(GAP_LOAD) + GAP_W'(2 * tracked_lane))) ||
                (in_gap && write_back && wb_slot == tracked_slot && gap_cycle <=
                 GAP_W'(GAP_WRITE + 1) + GAP_W'(2 * tracked_lane)));
      end
      if (written) begin
        assert (stored_row1 == written_row1);
        assert (stored_row0 == written_row0);
      end
      assert (u_chanmem.commit_valid_q[tracked] == commit.valid);
      if (commit.valid) assert (commit_row_written);
      if (commit_row_written) begin
        assert (stored_commit[COMMIT_ROW_W-1:0] == {commit.stamp, commit.words});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!first_cycle && rst_n) begin
      cover (load_cycle && load_commit[tracked_lane].valid);
      cover (read_last && cmd_valid && cmd == CMD_COMMIT && cmd_channel == tracked && commit.valid);
    end
  end

endmodule
