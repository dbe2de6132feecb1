// ============================================================================
// pa_trk_chanmem_sva.sv : checker of the channel swap, commands and host port
// ============================================================================

module pa_trk_chanmem_sva
  import pa_trk_pkg::*;
#(
    parameter  int GROUP        = 0,
    localparam int ROW_ADDR_W   = GROUP_CH_W + 1,
    localparam int COMMIT_ROW_W = STAMP_W + $bits(pa_trk_words_t)
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic               gap,
    input logic [  GAP_W-1:0] gap_cycle,
    input logic               write_back,
    input logic [ SLOT_W-1:0] wb_slot,
    input logic [ SLOT_W-1:0] load_slot,
    input logic [BLOCK_W-1:0] load_block,

    // Lanes
    input logic           [GROUP_LANES-1:0][  STATE_W-1:0] state,
    input logic           [GROUP_LANES-1:0]                started,
    input logic           [GROUP_LANES-1:0]                missed,
    input logic           [GROUP_LANES-1:0]                load,
    input logic           [GROUP_LANES-1:0][CHANNEL_W-1:0] load_channel,
    input logic           [GROUP_LANES-1:0][  BLOCK_W-1:0] load_block_seen,
    input logic           [GROUP_LANES-1:0]                load_state_valid,
    input logic           [GROUP_LANES-1:0][  STATE_W-1:0] load_state,
    input pa_trk_cfg_t    [GROUP_LANES-1:0]                load_cfg,
    input pa_trk_run_t    [GROUP_LANES-1:0]                load_run,
    input pa_trk_commit_t [GROUP_LANES-1:0]                load_commit,

    // Configuration port
    input logic                           req,
    input logic                           write,
    input logic                           fetch,
    input logic          [GROUP_CH_W-1:0] channel,
    input logic          [CFG_WORD_W-1:0] word,
    input logic          [          31:0] wdata,
    input logic                           ack,
    input logic          [          31:0] rdata,
    input pa_trk_cfg_t                    fetched,
    input logic                           cmd_valid,
    input pa_trk_cmd_e                    cmd,
    input logic          [GROUP_CH_W-1:0] cmd_channel,
    input logic          [   STAMP_W-1:0] cmd_stamp,
    input pa_trk_words_t                  cmd_words,
    input logic                           event_valid,
    input logic          [GROUP_CH_W-1:0] event_channel,
    input logic                           event_started,
    input logic                           event_missed,

    // Memories and rows
    input logic                      state_read,
    input logic [    ROW_ADDR_W-1:0] state_read_addr,
    input logic                      state_write,
    input logic [    ROW_ADDR_W-1:0] state_write_addr,
    input logic                      host_read,
    input logic                      commit_read,
    input logic [    ROW_ADDR_W-1:0] commit_read_addr,
    input logic                      commit_write,
    input logic [    ROW_ADDR_W-1:0] commit_write_addr,
    input logic [  COMMIT_ROW_W-1:0] commit_wdata,
    input logic [GROUP_CHANNELS-1:0] commit_valid
);

  localparam int ACK_LIMIT = 16;
  localparam int WAIT_W = $clog2(ACK_LIMIT + 1);
  localparam int ROW_WORDS = CFG_WORDS / CFG_ROWS;
  localparam int SWAP_CYCLES = 2 * GROUP_LANES;
  localparam logic [CHANNEL_W-GROUP_CH_W-1:0] GROUP_NUMBER = (CHANNEL_W - GROUP_CH_W)'(GROUP);

  typedef logic [CFG_WORDS-1:0][31:0] cfg_words_t;

  default clocking cb @(posedge clk);
  endclocking

  // Checks start two cycles after reset, so that no property sees the design
  // in reset through $past, whether the disable condition is taken at the
  // clock edge or after it.
  logic was_out_of_reset;
  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    was_out_of_reset <= rst_n;
    settled          <= was_out_of_reset;
  end

  assign checking = rst_n && was_out_of_reset && settled;

  default disable iff (!checking);

  // --------------------------------------------------------------------------
  // Swap cycles
  // --------------------------------------------------------------------------
  logic [GROUP_LANES-1:0] write_row0;
  logic [GROUP_LANES-1:0] write_row1;
  logic [GROUP_LANES-1:0] read_first;
  logic [GROUP_LANES-1:0] read_last;
  logic [GROUP_LANES-1:0] load_cycle;
  logic                   read_window;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_cycles
    assign write_row0[lane] = gap && write_back && gap_cycle == GAP_W'(GAP_WRITE + 2 * lane);
    assign write_row1[lane] = gap && write_back && gap_cycle == GAP_W'(GAP_WRITE + 2 * lane + 1);
    assign read_first[lane] = gap && gap_cycle == GAP_W'(GAP_READ + 2 * lane);
    assign read_last[lane]  = gap && gap_cycle == GAP_W'(GAP_READ + 2 * lane + 1);
    assign load_cycle[lane] = gap && gap_cycle == GAP_W'(GAP_LOAD + 2 * lane);
  end

  assign read_window = gap && gap_cycle >= GAP_W'(GAP_READ) &&
      gap_cycle < GAP_W'(GAP_READ + SWAP_CYCLES);

  // --------------------------------------------------------------------------
  // State rows
  // --------------------------------------------------------------------------
  // A state row is stale from the load of its channel until the lane writes
  // it back. The memory must never read a stale row.
  typedef struct packed {
    logic [GROUP_CH_W-SLOT_W-1:0] lane;
    logic [SLOT_W-1:0]            slot;
    logic                         row;
  } row_addr_t;

  row_addr_t write_at;
  row_addr_t read_at;

  assign write_at = state_write_addr;
  assign read_at  = state_read_addr;

  logic [STATE_ROW_W-1:0] written_rows[2*GROUP_CHANNELS];
  logic [GROUP_CHANNELS-1:0] written_valid;
  logic [2*GROUP_CHANNELS-1:0] stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= '0;
      stale         <= '0;
    end else begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        if (write_row0[lane]) begin
          written_rows[{lane[1:0], wb_slot, 1'b0}] <= state[lane][STATE_ROW_W-1:0];
          stale[{lane[1:0], wb_slot, 1'b0}] <= 1'b0;
        end
        if (write_row1[lane]) begin
          written_rows[{lane[1:0], wb_slot, 1'b1}] <= state[lane][STATE_W-1:STATE_ROW_W];
          written_valid[{lane[1:0], wb_slot}] <= 1'b1;
          stale[{lane[1:0], wb_slot, 1'b1}] <= 1'b0;
        end
        if (load[lane]) begin
          stale[{lane[1:0], load_slot, 1'b0}] <= 1'b1;
          stale[{lane[1:0], load_slot, 1'b1}] <= 1'b1;
        end
      end
    end
  end

  a_state_read_after_write_back :
  assert property (state_read |-> !stale[state_read_addr])
  else $error("state row %0d read before its write-back", state_read_addr);

  a_state_write_of_loaded :
  assert property (state_write |-> stale[state_write_addr])
  else $error("state row %0d written back without a load", state_write_addr);

  a_state_write_cycle :
  assert property (state_write |-> gap && write_back && write_at.slot == wb_slot &&
      gap_cycle == GAP_W'(GAP_WRITE + 2 * write_at.lane + write_at.row))
  else $error("state written outside its lane's write-back cycle");

  // Each lane reads row 1 first and row 0 last.
  a_state_read_cycle :
  assert property (state_read |-> gap && read_at.slot == load_slot &&
      gap_cycle == GAP_W'(GAP_READ + 2 * read_at.lane + !read_at.row))
  else $error("state read outside its lane's read cycle");

  a_state_writes_complete :
  assert property (|(write_row0 | write_row1) |-> state_write)
  else $error("write-back cycle without a state write");

  // --------------------------------------------------------------------------
  // Loads
  // --------------------------------------------------------------------------
  cfg_words_t                           written_cfg    [GROUP_CHANNELS];
  logic           [ROW_WORDS-1:0][31:0] read_cfg_row0;
  logic           [ROW_WORDS-1:0][31:0] read_cfg_row1;
  pa_trk_run_t                          read_run;
  pa_trk_commit_t                       read_commit;
  pa_trk_run_t                          expected_run   [GROUP_CHANNELS];
  pa_trk_commit_t                       expected_commit[GROUP_CHANNELS];

  // Configuration, run and commit rows as they were in the lane's read
  // cycles, configuration row 1 in the first and the rest in the last. A
  // command in the load cycle itself is stamped with a later block.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      if (read_first[lane]) begin
        read_cfg_row1 <= written_cfg[{lane[1:0], load_slot}][CFG_WORDS-1:ROW_WORDS];
      end
      if (read_last[lane]) begin
        read_cfg_row0 <= written_cfg[{lane[1:0], load_slot}][ROW_WORDS-1:0];
        read_run      <= expected_run[{lane[1:0], load_slot}];
        read_commit   <= expected_commit[{lane[1:0], load_slot}];
      end
    end
  end

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_load
    logic [GROUP_CH_W-1:0] index;
    logic [   STATE_W-1:0] written_state;

    assign index         = {lane[1:0], load_slot};
    assign written_state = {written_rows[{index, 1'b1}], written_rows[{index, 1'b0}]};

    a_load_cycle :
    assert property (load[lane] == load_cycle[lane])
    else $error("lane %0d load outside gap cycle %0d", lane, GAP_LOAD + 2 * lane);

    a_load_channel :
    assert property (load[lane] |-> load_channel[lane] == {GROUP_NUMBER, index} &&
        load_block_seen[lane] == load_block)
    else $error("lane %0d loaded the wrong channel or block", lane);

    a_load_state :
    assert property (load[lane] |-> load_state_valid[lane] == written_valid[index] &&
        load_state[lane] == (written_valid[index] ? written_state : '0))
    else $error("lane %0d loaded a state other than the one written back", lane);

    a_load_cfg :
    assert property (load[lane] |-> load_cfg[lane] == unpack_cfg({read_cfg_row1, read_cfg_row0}))
    else $error("lane %0d loaded a configuration other than the one written", lane);

    // The whole commit row, so that no load takes part of an older commit.
    // Without a valid commit the row loads as zero.
    a_load_commands :
    assert property (load[lane] |-> load_run[lane] == read_run &&
        load_commit[lane] == (read_commit.valid ? read_commit : '0))
    else $error("lane %0d loaded run or commit rows other than the commands gave", lane);
  end

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < GROUP_CHANNELS; index++) begin
        expected_run[index]    <= '0;
        expected_commit[index] <= '0;
      end
    end else if (cmd_valid) begin
      if (cmd == CMD_START) begin
        expected_run[cmd_channel].start_gen   <= !expected_run[cmd_channel].start_gen;
        expected_run[cmd_channel].start_stamp <= cmd_stamp;
        expected_run[cmd_channel].stop_valid  <= 1'b0;
        expected_commit[cmd_channel].valid    <= 1'b0;
      end
      if (cmd == CMD_STOP) begin
        expected_run[cmd_channel].stop_valid <= 1'b1;
        expected_run[cmd_channel].stop_stamp <= cmd_stamp;
      end
      if (cmd == CMD_COMMIT) begin
        expected_commit[cmd_channel] <= '{valid: 1'b1, stamp: cmd_stamp, words: cmd_words};
      end
    end
  end

  // A COMMIT writes its stamp and words as one memory row in its own cycle,
  // and nothing else writes that memory.
  logic commit_command;

  assign commit_command = cmd_valid && cmd == CMD_COMMIT;

  a_commit_write_whole :
  assert property (commit_command |-> commit_write &&
      commit_write_addr == {1'b0, cmd_channel} && commit_wdata == {cmd_stamp, cmd_words})
  else $error("commit of channel %0d not written whole in its cycle", cmd_channel);

  a_commit_write_only_by_command :
  assert property (commit_write |-> commit_command)
  else $error("commit memory written without a COMMIT");

  // The commit row is read in every lane's last read cycle and in no other.
  logic [ROW_ADDR_W-1:0] last_read_addr;

  always_comb begin
    last_read_addr = '0;
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      if (read_last[lane]) begin
        last_read_addr = {1'b0, lane[1:0], load_slot};
      end
    end
  end

  a_commit_read_cycle :
  assert property (commit_read == |read_last)
  else $error("commit memory read outside a last read cycle, or not read in one");

  a_commit_read_addr :
  assert property (commit_read |-> commit_read_addr == last_read_addr)
  else $error("commit memory read at row %0d, not the loading channel's", commit_read_addr);

  // The valid flag of the previous cycle is kept in flops, because $past on
  // these rows gave false failures in Verilator.
  for (genvar index = 0; index < GROUP_CHANNELS; index++) begin : g_commit
    logic previous_valid;
    logic was_started;
    logic was_committed;

    always_ff @(posedge clk) begin
      previous_valid <= commit_valid[index];
      was_started    <= cmd_valid && cmd == CMD_START && cmd_channel == GROUP_CH_W'(index);
      was_committed  <= cmd_valid && cmd == CMD_COMMIT && cmd_channel == GROUP_CH_W'(index);
    end

    a_commit_valid :
    assert property (commit_valid[index] == (was_committed || (previous_valid && !was_started)))
    else $error("commit flag %0d changed without a command", index);
  end

  a_command_known :
  assert property (cmd_valid |-> cmd inside {CMD_START, CMD_STOP, CMD_COMMIT})
  else $error("unknown command");

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic                  row0_event;
  logic [GROUP_CH_W-1:0] row0_channel;
  logic                  row0_started;
  logic                  row0_missed;
  logic                  expected_event;
  logic [GROUP_CH_W-1:0] expected_channel;
  logic                  expected_started;
  logic                  expected_missed;

  always_comb begin
    row0_event   = 1'b0;
    row0_channel = '0;
    row0_started = 1'b0;
    row0_missed  = 1'b0;
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      if (write_row0[lane]) begin
        row0_event   = started[lane] || missed[lane];
        row0_channel = {lane[1:0], wb_slot};
        row0_started = started[lane];
        row0_missed  = missed[lane];
      end
    end
  end

  // Events follow the sampling at the lane's row 0 write-back by one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_event <= 1'b0;
    end else begin
      expected_event <= row0_event;
    end
    expected_channel <= row0_channel;
    expected_started <= row0_started;
    expected_missed  <= row0_missed;
  end

  a_event :
  assert property (event_valid == expected_event)
  else $error("start or miss event not after its lane's write-back");

  a_event_fields :
  assert property (event_valid |-> event_channel == expected_channel &&
      event_started == expected_started && event_missed == expected_missed)
  else $error("event names the wrong channel or kind");

  // --------------------------------------------------------------------------
  // Host accesses
  // --------------------------------------------------------------------------
  logic [WAIT_W-1:0] host_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait <= '0;
    end else begin
      host_wait <= (req && !ack) ? host_wait + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < GROUP_CHANNELS; index++) begin
        written_cfg[index] <= '0;
      end
    end else if (req && write && !fetch && ack) begin
      written_cfg[channel][word] <= wdata;
    end
  end

  a_ack_bound :
  assert property (req && !ack |-> host_wait < WAIT_W'(ACK_LIMIT))
  else $error("configuration access not acknowledged within %0d cycles", ACK_LIMIT);

  a_ack_with_req :
  assert property (ack |-> req)
  else $error("acknowledge without an access");

  a_ack_single :
  assert property (ack |=> !ack)
  else $error("acknowledge longer than one cycle");

  a_req_held :
  assert property (req && !ack |=> req && $stable({write, fetch, channel, word, wdata}))
  else $error("access changed before its acknowledge");

  a_read_data :
  assert property (req && ack && !write && !fetch |-> rdata == written_cfg[channel][word])
  else $error("word %0d of channel %0d read back wrong", word, channel);

  a_fetch_data :
  assert property (req && ack && fetch |-> fetched == unpack_cfg(written_cfg[channel]))
  else $error("fetched configuration of channel %0d wrong", channel);

  a_host_read_outside_lanes :
  assert property (host_read |-> !read_window && !state_read)
  else $error("host read in a lane read cycle");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  cover_slow_access :
  cover property (ack && host_wait >= WAIT_W'(SWAP_CYCLES));

  cover_fetch_across_lanes :
  cover property (req && fetch && ack && host_wait >= WAIT_W'(SWAP_CYCLES));

  cover_commit_at_load :
  cover property (cmd_valid && cmd == CMD_COMMIT && |load);

  cover_event :
  cover property (event_valid);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_commit_first_gap_cycle :
  cover property (cmd_valid && cmd == CMD_COMMIT && gap && gap_cycle == '0);

  c_commit_last_gap_cycle :
  cover property (cmd_valid && cmd == CMD_COMMIT && gap && gap_cycle == '1);

  c_commit_at_row_read :
  cover property (commit_write && commit_read && commit_write_addr == commit_read_addr);

endmodule

bind pa_trk_chanmem pa_trk_chanmem_sva #(
    .GROUP(GROUP)
) u_chanmem_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gap(sched.gap),
    .gap_cycle(sched.gap_cycle),
    .write_back(sched.write_back),
    .wb_slot(sched.wb_slot),
    .load_slot(sched.load_slot),
    .load_block(sched.load_block),
    .state({chans[3].state, chans[2].state, chans[1].state, chans[0].state}),
    .started({chans[3].started, chans[2].started, chans[1].started, chans[0].started}),
    .missed({chans[3].missed, chans[2].missed, chans[1].missed, chans[0].missed}),
    .load({chans[3].load, chans[2].load, chans[1].load, chans[0].load}),
    .load_channel({
      chans[3].load_channel, chans[2].load_channel, chans[1].load_channel, chans[0].load_channel
    }),
    .load_block_seen({
      chans[3].load_block, chans[2].load_block, chans[1].load_block, chans[0].load_block
    }),
    .load_state_valid({
      chans[3].load_state_valid,
      chans[2].load_state_valid,
      chans[1].load_state_valid,
      chans[0].load_state_valid
    }),
    .load_state({
      chans[3].load_state, chans[2].load_state, chans[1].load_state, chans[0].load_state
    }),
    .load_cfg({chans[3].load_cfg, chans[2].load_cfg, chans[1].load_cfg, chans[0].load_cfg}),
    .load_run({chans[3].load_run, chans[2].load_run, chans[1].load_run, chans[0].load_run}),
    .load_commit({
      chans[3].load_commit, chans[2].load_commit, chans[1].load_commit, chans[0].load_commit
    }),
    .req(cfg.req),
    .write(cfg.write),
    .fetch(cfg.fetch),
    .channel(cfg.channel),
    .word(cfg.word),
    .wdata(cfg.wdata),
    .ack(cfg.ack),
    .rdata(cfg.rdata),
    .fetched(cfg.cfg),
    .cmd_valid(cfg.cmd_valid),
    .cmd(cfg.cmd),
    .cmd_channel(cfg.cmd_channel),
    .cmd_stamp(cfg.cmd_stamp),
    .cmd_words(cfg.cmd_words),
    .event_valid(cfg.event_valid),
    .event_channel(cfg.event_channel),
    .event_started(cfg.event_started),
    .event_missed(cfg.event_missed),
    .state_read(swap_read_q),
    .state_read_addr(lane_read_addr_q),
    .state_write(swap_write_q),
    .state_write_addr(state_write_addr),
    .host_read(host_read),
    .commit_read(commit_read),
    .commit_read_addr({1'b0, read_index}),
    .commit_write(commit_write),
    .commit_write_addr({1'b0, cfg.cmd_channel}),
    .commit_wdata(commit_wdata),
    .commit_valid(commit_valid_q)
);
