// ============================================================================
// pa_trk_chanmem.sv : channel state and configuration of one lane group
// ============================================================================

module pa_trk_chanmem
  import pa_trk_pkg::*;
#(
    parameter int GROUP = 0
) (
    input logic clk,
    input logic rst_n,
    pa_trk_sched_if.chanmem sched,
    pa_trk_chan_if.memory chans[GROUP_LANES],
    pa_trk_cfg_if.memory cfg
);

  localparam int LANE_SEL_W = $clog2(GROUP_LANES);
  localparam int ROW_ADDR_W = GROUP_CH_W + 1;
  localparam int SWAP_CYCLES = 2 * GROUP_LANES;
  localparam int WRITE_SOURCES = STATE_ROWS * GROUP_LANES;
  localparam int ROW_WORDS = CFG_WORDS / CFG_ROWS;
  localparam int WORD_SELECT_W = $clog2(ROW_WORDS);
  localparam int COMMIT_ROW_W = STAMP_W + $bits(pa_trk_words_t);

  typedef logic [ROW_WORDS-1:0][31:0] cfg_words_t;

  localparam logic [GAP_W-1:0] WRITE_AHEAD = GAP_W'(GAP_WRITE - 1);
  localparam logic [GAP_W-1:0] READ_AHEAD = GAP_W'(GAP_READ - 1);
  localparam logic [CHANNEL_W-GROUP_CH_W-1:0] GROUP_NUMBER = (CHANNEL_W - GROUP_CH_W)'(GROUP);

  if (GAP_LOAD != GAP_READ + 2) begin : g_load_check
    $error("pa_trk_chanmem: a load must follow its row reads, GAP_LOAD = GAP_READ + 2");
  end

  if (GAP_WRITE + SWAP_CYCLES > GAP_READ) begin : g_window_check
    $error("pa_trk_chanmem: the write-back window overlaps the read window");
  end

  // --------------------------------------------------------------------------
  // Swap windows
  // --------------------------------------------------------------------------
  // Lane j writes back rows 0 and 1 in gap cycles GAP_WRITE + 2j and + 2j + 1.
  // It reads row 1 in GAP_READ + 2j and row 0 in GAP_READ + 2j + 1, so the
  // row held for the load is row 1, whose top bits the lane leaves unused.
  // Each access is decoded one cycle early, so the memory controls and the
  // write data select come from flops. The groups run in step, and each
  // resets its write select to its own value, which no write reads, so that
  // synthesis cannot join the selects of all three groups into one net of
  // their combined fan-out.
  logic [         GAP_W-1:0] write_offset;
  logic [         GAP_W-1:0] read_offset;
  logic                      write_window;
  logic                      read_window;

  logic                      swap_write_q;
  logic [    LANE_SEL_W-1:0] swap_write_lane_q;
  logic                      swap_write_row_q;
  logic [        SLOT_W-1:0] swap_write_slot_q;
  logic                      swap_read_q;
  logic [    LANE_SEL_W-1:0] swap_read_lane_q;
  logic                      swap_read_last_q;
  logic [        SLOT_W-1:0] swap_read_slot_q;
  logic [ WRITE_SOURCES-1:0] write_select_q;
  logic [   GROUP_LANES-1:0] load_q;
  logic [    GROUP_CH_W-1:0] load_index_q;
  logic [    GROUP_CH_W-1:0] read_index;
  logic [    GROUP_CH_W-1:0] read_index_ahead;
  logic [GROUP_CHANNELS-1:0] load_select_q;
  logic [    ROW_ADDR_W-1:0] lane_read_addr_q;

  assign write_offset     = sched.gap_cycle - WRITE_AHEAD;
  assign read_offset      = sched.gap_cycle - READ_AHEAD;
  assign write_window     = sched.gap && sched.write_back && write_offset < GAP_W'(SWAP_CYCLES);
  assign read_window      = sched.gap && read_offset < GAP_W'(SWAP_CYCLES);
  assign read_index       = {swap_read_lane_q, swap_read_slot_q};
  assign read_index_ahead = {read_offset[LANE_SEL_W:1], sched.load_slot};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_write_q      <= 1'b0;
      swap_write_lane_q <= '0;
      swap_write_row_q  <= 1'b0;
      swap_write_slot_q <= '0;
      swap_read_q       <= 1'b0;
      swap_read_lane_q  <= '0;
      swap_read_last_q  <= 1'b0;
      swap_read_slot_q  <= '0;
      write_select_q    <= WRITE_SOURCES'(1) << GROUP;
      load_q            <= '0;
      load_index_q      <= '0;
      load_select_q     <= '0;
      lane_read_addr_q  <= '0;
    end else begin
      swap_write_q      <= write_window;
      swap_write_lane_q <= write_offset[LANE_SEL_W:1];
      swap_write_row_q  <= write_offset[0];
      swap_write_slot_q <= sched.wb_slot;
      swap_read_q       <= read_window;
      swap_read_lane_q  <= read_offset[LANE_SEL_W:1];
      swap_read_last_q  <= read_offset[0];
      swap_read_slot_q  <= sched.load_slot;
      load_q            <= '0;
      if (swap_read_q && swap_read_last_q) begin
        load_q[swap_read_lane_q] <= 1'b1;
      end
      load_index_q   <= read_index;

      // One-hot lane and row of the next write-back
      write_select_q <= '0;
      if (write_window) begin
        write_select_q[write_offset[LANE_SEL_W:0]] <= 1'b1;
      end

      // Row of the next lane read, zero outside the window. The memories take
      // it rather than the lane and row fields, which equal those of the
      // write side, eight cycles earlier, and are joined with them.
      lane_read_addr_q <= '0;
      if (read_window) begin
        lane_read_addr_q <= {read_offset[LANE_SEL_W:1], sched.load_slot, !read_offset[0]};
      end

      // One-hot channel of the next last read, for the flag, run and commit
      // rows
      load_select_q <= '0;
      if (read_window && read_offset[0]) begin
        load_select_q[read_index_ahead] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // State memory
  // --------------------------------------------------------------------------
  logic [       STATE_W-1:0] lane_state       [GROUP_LANES];
  logic [   GROUP_LANES-1:0] lane_started;
  logic [   GROUP_LANES-1:0] lane_missed;
  logic [   STATE_ROW_W-1:0] state_wdata;
  logic [    ROW_ADDR_W-1:0] state_write_addr;
  logic [   STATE_ROW_W-1:0] state_rdata;
  logic [   STATE_ROW_W-1:0] state_row1_q;
  logic [GROUP_CHANNELS-1:0] state_valid_q;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane_state
    assign lane_state[lane]   = chans[lane].state;
    assign lane_started[lane] = chans[lane].started;
    assign lane_missed[lane]  = chans[lane].missed;
  end

  assign state_write_addr = {swap_write_lane_q, swap_write_slot_q, swap_write_row_q};

  always_comb begin
    state_wdata = '0;
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      for (int row = 0; row < STATE_ROWS; row++) begin
        if (write_select_q[STATE_ROWS*lane+row]) begin
          state_wdata = state_wdata | lane_state[lane][STATE_ROW_W*row+:STATE_ROW_W];
        end
      end
    end
  end

  pa_ram_1r1w #(
      .DEPTH(2 * GROUP_CHANNELS),
      .WIDTH(STATE_ROW_W)
  ) u_state (
      .clk       (clk),
      .read      (swap_read_q),
      .read_addr (lane_read_addr_q),
      .rdata     (state_rdata),
      .write     (swap_write_q),
      .write_addr(state_write_addr),
      .wdata     (state_wdata)
  );

  // Row 1 arrives in the cycle of the row 0 read and is needed in the next,
  // the load cycle, so the register samples the read data in every cycle.
  always_ff @(posedge clk) begin
    state_row1_q <= state_rdata;
  end

  // A channel's state is valid once both of its rows are written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_valid_q <= '0;
    end else if (swap_write_q && swap_write_row_q) begin
      state_valid_q[{swap_write_lane_q, swap_write_slot_q}] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Start and miss events
  // --------------------------------------------------------------------------
  // The flags are sampled with state row 0 and reported in the next cycle.
  logic                  event_valid_q;
  logic [GROUP_CH_W-1:0] event_channel_q;
  logic                  event_started_q;
  logic                  event_missed_q;
  logic                  event_write;

  assign event_write = swap_write_q && !swap_write_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q   <= 1'b0;
      event_channel_q <= '0;
      event_started_q <= 1'b0;
      event_missed_q  <= 1'b0;
    end else begin
      event_valid_q <= event_write &&
          (lane_started[swap_write_lane_q] || lane_missed[swap_write_lane_q]);
      if (event_write) begin
        event_channel_q <= {swap_write_lane_q, swap_write_slot_q};
        event_started_q <= lane_started[swap_write_lane_q];
        event_missed_q  <= lane_missed[swap_write_lane_q];
      end
    end
  end

  assign cfg.event_valid   = event_valid_q;
  assign cfg.event_channel = event_channel_q;
  assign cfg.event_started = event_started_q;
  assign cfg.event_missed  = event_missed_q;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // A command rewrites its channel's run row whole in one cycle. The commit
  // valid flags are flops, so that a START clears a commit without a memory
  // write.
  pa_trk_run_t                      run_q          [GROUP_CHANNELS];
  logic        [GROUP_CHANNELS-1:0] commit_valid_q;
  logic                             commit_write;

  assign commit_write = cfg.cmd_valid && cfg.cmd == CMD_COMMIT;

  for (genvar channel = 0; channel < GROUP_CHANNELS; channel++) begin : g_command
    logic selected;

    assign selected = cfg.cmd_valid && cfg.cmd_channel == GROUP_CH_W'(channel);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        run_q[channel]          <= '0;
        commit_valid_q[channel] <= 1'b0;
      end else if (selected) begin
        case (cfg.cmd)
          CMD_START: begin
            run_q[channel].start_gen   <= !run_q[channel].start_gen;
            run_q[channel].start_stamp <= cfg.cmd_stamp;
            run_q[channel].stop_valid  <= 1'b0;
            commit_valid_q[channel]    <= 1'b0;
          end
          CMD_STOP: begin
            run_q[channel].stop_valid <= 1'b1;
            run_q[channel].stop_stamp <= cfg.cmd_stamp;
          end
          CMD_COMMIT: commit_valid_q[channel] <= 1'b1;
          default:    ;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commit memory
  // --------------------------------------------------------------------------
  // A commit's stamp and words are written as one row in one cycle and read
  // as one row in one cycle, in the lane's last read, so a load never takes
  // half of an old commit and half of a new one. Rows 16 to 31 are unused.
  logic                    commit_read;
  logic [COMMIT_ROW_W-1:0] commit_wdata;
  logic [COMMIT_ROW_W-1:0] commit_rdata;

  assign commit_read  = swap_read_q && swap_read_last_q;
  assign commit_wdata = {cfg.cmd_stamp, cfg.cmd_words};

  pa_ram_1r1w #(
      .DEPTH    (2 * GROUP_CHANNELS),
      .WIDTH    (COMMIT_ROW_W),
      .FLOP_BITS(0)
  ) u_commit (
      .clk       (clk),
      .read      (commit_read),
      .read_addr ({1'b0, read_index}),
      .rdata     (commit_rdata),
      .write     (commit_write),
      .write_addr({1'b0, cfg.cmd_channel}),
      .wdata     (commit_wdata)
  );

  // --------------------------------------------------------------------------
  // Configuration memory
  // --------------------------------------------------------------------------
  // Rows never written since reset read as zero. The written flag is sampled
  // with the read, so a row written in the cycle of its read still reads as
  // its old value.
  typedef enum logic [1:0] {
    HOST_IDLE   = 2'd0,
    HOST_SECOND = 2'd1,
    HOST_ACK    = 2'd2
  } host_state_e;

  host_state_e                        host_state_q;
  host_state_e                        host_next;
  logic                               host_read;
  logic                               host_write;
  logic                               host_row;
  logic        [      ROW_ADDR_W-1:0] host_addr;

  logic                               cfg_read;
  logic        [      ROW_ADDR_W-1:0] cfg_read_addr;
  logic        [       CFG_ROW_W-1:0] cfg_rdata;
  cfg_words_t                         cfg_row;
  logic        [2*GROUP_CHANNELS-1:0] cfg_written_q;
  logic                               cfg_read_written_q;
  cfg_words_t                         cfg_row1_q;
  cfg_words_t                         merged_row;
  pa_trk_cfg_t                        read_cfg;

  // The lanes read only in gap cycles GAP_READ to GAP_READ + 7, and a host
  // row read waits for a cycle outside them. A fetch reads row 1 and then
  // row 0 in the next cycle, so it also waits until that cycle is free. The
  // lane address is zero outside the window, so the read address is an OR
  // of the two.
  always_comb begin
    case (host_state_q)
      HOST_IDLE:   host_read = cfg.req && !swap_read_q && !(cfg.fetch && read_window);
      HOST_SECOND: host_read = 1'b1;
      default:     host_read = 1'b0;
    endcase
  end

  assign host_row      = host_state_q == HOST_IDLE && (cfg.fetch || cfg.word[CFG_WORD_W-1]);
  assign host_addr     = {cfg.channel, host_row};
  assign host_write    = host_state_q == HOST_ACK && cfg.write && !cfg.fetch;
  assign cfg_read      = swap_read_q || host_read;
  assign cfg_read_addr = lane_read_addr_q | (host_read ? host_addr : '0);

  always_comb begin
    cfg_row = '0;
    if (cfg_read_written_q) begin
      cfg_row = cfg_words_t'(cfg_rdata);
    end
  end

  // A word write merges the word into the row read in the cycle before and
  // writes the row back in the acknowledge cycle.
  always_comb begin
    merged_row                              = cfg_row;
    merged_row[cfg.word[WORD_SELECT_W-1:0]] = cfg.wdata;
  end

  pa_ram_1r1w #(
      .DEPTH(2 * GROUP_CHANNELS),
      .WIDTH(CFG_ROW_W)
  ) u_config (
      .clk       (clk),
      .read      (cfg_read),
      .read_addr (cfg_read_addr),
      .rdata     (cfg_rdata),
      .write     (host_write),
      .write_addr({cfg.channel, cfg.word[CFG_WORD_W-1]}),
      .wdata     (CFG_ROW_W'(merged_row))
  );

  // The flag of each reader is looked up apart, so the lane window picks
  // only the result.
  logic lane_row_written;
  logic host_row_written;

  assign lane_row_written = cfg_written_q[lane_read_addr_q];
  assign host_row_written = cfg_written_q[host_addr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_written_q      <= '0;
      cfg_read_written_q <= 1'b0;
    end else begin
      cfg_read_written_q <= swap_read_q ? lane_row_written : host_row_written;
      if (host_write) begin
        cfg_written_q[{cfg.channel, cfg.word[CFG_WORD_W-1]}] <= 1'b1;
      end
    end
  end

  // Row 1 of a lane's load and of a host fetch share one register. Both
  // read row 1 first and row 0 in the next cycle and take both rows in the
  // cycle after, the load or the acknowledge, so the register samples the
  // read row in every cycle.
  always_ff @(posedge clk) begin
    cfg_row1_q <= cfg_row;
  end

  // --------------------------------------------------------------------------
  // Host accesses
  // --------------------------------------------------------------------------
  // A word read or write takes one row read and is acknowledged in the next
  // cycle, and a fetch takes two.
  always_comb begin
    host_next = host_state_q;
    case (host_state_q)
      HOST_IDLE: begin
        if (host_read) begin
          host_next = cfg.fetch ? HOST_SECOND : HOST_ACK;
        end
      end
      HOST_SECOND: host_next = HOST_ACK;
      default:     host_next = HOST_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state_q <= HOST_IDLE;
    end else begin
      host_state_q <= host_next;
    end
  end

  assign read_cfg  = unpack_cfg({cfg_row1_q, cfg_row});
  assign cfg.ack   = host_state_q == HOST_ACK;
  assign cfg.rdata = cfg_row[cfg.word[WORD_SELECT_W-1:0]];
  assign cfg.cfg   = read_cfg;

  // --------------------------------------------------------------------------
  // Loads
  // --------------------------------------------------------------------------
  // The state-valid flag, run row and commit flag are taken in the cycle of
  // the last read, one cycle before the load, together with the commit row.
  // A command in that cycle or in the load cycle is stamped with a block that
  // this load does not apply. The flags and rows are picked by the one-hot
  // select, which is zero outside last reads, so the load fields are zero
  // between loads.
  logic                         selected_state_valid;
  logic                         selected_commit_valid;
  pa_trk_run_t                  selected_run;
  logic                         load_state_valid_q;
  logic                         load_commit_valid_q;
  pa_trk_run_t                  load_run_q;
  logic           [STATE_W-1:0] load_state;
  pa_trk_commit_t               load_commit;

  always_comb begin
    selected_state_valid  = |(load_select_q & state_valid_q);
    selected_commit_valid = |(load_select_q & commit_valid_q);
    selected_run          = '0;
    for (int channel = 0; channel < GROUP_CHANNELS; channel++) begin
      if (load_select_q[channel]) begin
        selected_run = selected_run | run_q[channel];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state_valid_q  <= 1'b0;
      load_commit_valid_q <= 1'b0;
      load_run_q          <= '0;
    end else begin
      load_state_valid_q  <= selected_state_valid;
      load_commit_valid_q <= selected_commit_valid;
      load_run_q          <= selected_run;
    end
  end

  assign load_state  = load_state_valid_q ? {state_row1_q, state_rdata} : '0;
  assign load_commit = load_commit_valid_q ? {1'b1, commit_rdata} : '0;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_load
    assign chans[lane].load             = load_q[lane];
    assign chans[lane].load_channel     = {GROUP_NUMBER, load_index_q};
    assign chans[lane].load_block       = sched.load_block;
    assign chans[lane].load_state_valid = load_state_valid_q;
    assign chans[lane].load_state       = load_state;
    assign chans[lane].load_cfg         = read_cfg;
    assign chans[lane].load_run         = load_run_q;
    assign chans[lane].load_commit      = load_commit;
  end

endmodule
