// ============================================================================
// pa_trk_lane_ctrl.sv : lane schedule, channel commands and fetch window
// ============================================================================

module pa_trk_lane_ctrl
  import pa_trk_pkg::*;
  import pa_trk_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic                       proc,
    input logic         [ PAIR_W-1:0] index,
    input logic         [BLOCK_W-1:0] block,
    input pa_trk_pair_t               pair,
    input logic                       gap,
    input logic         [  GAP_W-1:0] gap_cycle,

    // Channel load
    input logic                             load,
    input logic             [CHANNEL_W-1:0] load_channel,
    input logic             [  BLOCK_W-1:0] load_block,
    input logic                             load_port,
    input logic             [  COUNT_W-1:0] load_start_sample,
    input pa_trk_lane_cfg_t                 load_cfg,
    input pa_trk_run_t                      load_run,
    input logic                             load_commit_valid,
    input logic             [  STAMP_W-1:0] load_commit_stamp,
    input pa_trk_chstate_e                  restore_chstate,
    input logic                             restore_start_gen,
    input logic                             restore_fresh,

    // Commands applied at the load
    output logic start,
    output logic commit_now,
    output logic commit_pend,

    // Loaded channel
    output pa_trk_lane_cfg_t                 cfg,
    output logic             [CHANNEL_W-1:0] channel,
    output pa_trk_chstate_e                  chstate,
    output logic                             start_gen,
    output logic                             active,
    output logic                             armed,
    output logic                             settled,

    // Samples
    output logic                         step,
    output pa_trk_sample_t               sample,
    output logic           [COUNT_W-1:0] sample_index,

    // Fetch window
    output logic fetch_open,
    output logic fetch_close,

    // Write-back events
    output logic started,
    output logic missed
);

  localparam int SETTLE_CYCLES = 3;
  localparam int SETTLE_W = 2;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // START, then STOP, then COMMIT, each when its stamp is due for the loaded
  // block. A START whose sample precedes the block after the loaded one
  // makes the channel MISSED. A commit to a MISSED channel is harmless, so
  // its test leaves the start sample out.
  logic                          start_cmd;
  logic                          start_missed;
  logic                          stop_cmd;
  logic                          commit_cmd;
  logic            [BLOCK_W-1:0] start_block;
  logic            [BLOCK_W-1:0] late_margin;
  pa_trk_chstate_e               state_started;
  pa_trk_chstate_e               state_loaded;
  logic                          was_live;

  assign start_block = load_start_sample[COUNT_W-1:PAIR_W];
  assign late_margin = start_block - load_block - BLOCK_W'(1);
  assign start_cmd = load_run.start_gen != restore_start_gen && stamp_due(
      load_block, load_run.start_stamp
  );
  assign start_missed = late_margin[BLOCK_W-1];
  assign stop_cmd = load_run.stop_valid && stamp_due(load_block, load_run.stop_stamp);
  assign state_started = start_cmd ? (start_missed ? CH_MISSED : CH_ARMED) : restore_chstate;
  assign state_loaded = stop_cmd ? CH_IDLE : state_started;
  assign was_live = restore_chstate == CH_ARMED || restore_chstate == CH_RUNNING;
  assign commit_cmd = load_commit_valid && stamp_due(
      load_block, load_commit_stamp
  ) && !stop_cmd && (start_cmd || was_live);

  // The command outputs are read only in load cycles, so they leave load out
  // to keep the strobe's fan-out off the wide restore multiplexers.
  assign start = start_cmd;
  assign commit_now = commit_cmd && (start_cmd || restore_chstate == CH_ARMED || restore_fresh);
  assign commit_pend = commit_cmd && !commit_now;

  // --------------------------------------------------------------------------
  // Loaded configuration
  // --------------------------------------------------------------------------
  pa_trk_lane_cfg_t                 cfg_q;
  logic                             port_q;
  logic             [CHANNEL_W-1:0] channel_q;
  logic             [   PAIR_W-1:0] start_index_q;
  logic                             start_here_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q         <= '0;
      port_q        <= 1'b0;
      channel_q     <= '0;
      start_index_q <= '0;
      start_here_q  <= 1'b0;
    end else if (load) begin
      port_q        <= load_port;
      cfg_q         <= load_cfg;
      channel_q     <= load_channel;
      start_index_q <= load_start_sample[PAIR_W-1:0];
      start_here_q  <= state_loaded == CH_ARMED && start_block == load_block;
    end
  end

  // --------------------------------------------------------------------------
  // Sample input
  // --------------------------------------------------------------------------
  logic                         in_valid_q;
  logic                         in_start_q;
  pa_trk_sample_t               in_sample_q;
  logic           [COUNT_W-1:0] in_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_start_q <= 1'b0;
    end else begin
      in_valid_q <= proc;
      in_start_q <= proc && start_here_q && index == start_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (proc) begin
      in_sample_q <= pair[port_q];
      in_index_q  <= {block, index};
    end
  end

  // --------------------------------------------------------------------------
  // Channel state
  // --------------------------------------------------------------------------
  pa_trk_chstate_e chstate_q;
  logic            start_gen_q;
  logic            started_q;
  logic            missed_q;
  logic            begin_run;

  assign begin_run = in_valid_q && in_start_q && chstate_q == CH_ARMED;
  assign step      = in_valid_q && (chstate_q == CH_RUNNING || begin_run);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chstate_q   <= CH_IDLE;
      start_gen_q <= 1'b0;
      started_q   <= 1'b0;
      missed_q    <= 1'b0;
    end else if (load) begin
      chstate_q   <= state_loaded;
      start_gen_q <= start_cmd ? load_run.start_gen : restore_start_gen;
      started_q   <= 1'b0;
      missed_q    <= start_cmd && start_missed;
    end else if (begin_run) begin
      chstate_q <= CH_RUNNING;
      started_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Fetch window and settling
  // --------------------------------------------------------------------------
  // Compare flags need a few cycles after a load to follow the loaded
  // counters and family, so lead steps wait for them.
  logic                open_q;
  logic [SETTLE_W-1:0] settle_q;

  assign fetch_close = gap && gap_cycle == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      settle_q <= '0;
    end else begin
      if (load) begin
        open_q <= 1'b1;
      end else if (fetch_close) begin
        open_q <= 1'b0;
      end
      if (load) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign cfg          = cfg_q;
  assign channel      = channel_q;
  assign chstate      = chstate_q;
  assign start_gen    = start_gen_q;
  assign active       = chstate_q == CH_ARMED || chstate_q == CH_RUNNING;
  assign armed        = chstate_q == CH_ARMED;
  assign settled      = settle_q == '0;
  assign sample       = in_sample_q;
  assign sample_index = in_index_q;
  assign fetch_open   = open_q && !fetch_close;
  assign started      = started_q;
  assign missed       = missed_q;

endmodule
