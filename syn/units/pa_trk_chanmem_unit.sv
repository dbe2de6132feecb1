// ============================================================================
// pa_trk_chanmem_unit.sv : flat-port wrapper of pa_trk_chanmem for layout
// ============================================================================
module pa_trk_chanmem_unit
  import pa_trk_pkg::*;
#(
    parameter int GROUP = 0
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Schedule
    input  logic           [    COUNT_W-1:0]                sched_count,
    input  logic                                            sched_rate_error,
    input  logic                                            sched_proc,
    input  logic           [     SLOT_W-1:0]                sched_slot,
    input  logic           [     PAIR_W-1:0]                sched_index,
    input  logic           [    BLOCK_W-1:0]                sched_block,
    input  pa_trk_pair_t                                    sched_pair,
    input  logic                                            sched_gap,
    input  logic           [      GAP_W-1:0]                sched_gap_cycle,
    input  logic                                            sched_write_back,
    input  logic           [     SLOT_W-1:0]                sched_wb_slot,
    input  logic           [     SLOT_W-1:0]                sched_load_slot,
    input  logic           [    BLOCK_W-1:0]                sched_load_block,
    input  logic                                            sched_done,
    input  logic           [    BLOCK_W-1:0]                sched_done_block,
    // Channel swaps of the group's lanes
    output logic           [GROUP_LANES-1:0]                chan_load,
    output logic           [GROUP_LANES-1:0][CHANNEL_W-1:0] chan_load_channel,
    output logic           [GROUP_LANES-1:0][  BLOCK_W-1:0] chan_load_block,
    output logic           [GROUP_LANES-1:0]                chan_load_state_valid,
    output logic           [GROUP_LANES-1:0][  STATE_W-1:0] chan_load_state,
    output pa_trk_cfg_t    [GROUP_LANES-1:0]                chan_load_cfg,
    output pa_trk_run_t    [GROUP_LANES-1:0]                chan_load_run,
    output pa_trk_commit_t [GROUP_LANES-1:0]                chan_load_commit,
    input  logic           [GROUP_LANES-1:0][  STATE_W-1:0] chan_state,
    input  logic           [GROUP_LANES-1:0]                chan_started,
    input  logic           [GROUP_LANES-1:0]                chan_missed,
    // Configuration, commands and events
    input  logic                                            cfg_req,
    input  logic                                            cfg_write,
    input  logic                                            cfg_fetch,
    input  logic           [ GROUP_CH_W-1:0]                cfg_channel,
    input  logic           [ CFG_WORD_W-1:0]                cfg_word,
    input  logic           [           31:0]                cfg_wdata,
    output logic                                            cfg_ack,
    output logic           [           31:0]                cfg_rdata,
    output pa_trk_cfg_t                                     cfg_config,
    input  logic                                            cfg_cmd_valid,
    input  pa_trk_cmd_e                                     cfg_cmd,
    input  logic           [ GROUP_CH_W-1:0]                cfg_cmd_channel,
    input  logic           [    STAMP_W-1:0]                cfg_cmd_stamp,
    input  pa_trk_words_t                                   cfg_cmd_words,
    output logic                                            cfg_event_valid,
    output logic           [ GROUP_CH_W-1:0]                cfg_event_channel,
    output logic                                            cfg_event_started,
    output logic                                            cfg_event_missed
);
  pa_trk_sched_if sched ();
  pa_trk_chan_if chans[GROUP_LANES] ();
  pa_trk_cfg_if cfg ();

  assign sched.count      = sched_count;
  assign sched.rate_error = sched_rate_error;
  assign sched.proc       = sched_proc;
  assign sched.slot       = sched_slot;
  assign sched.index      = sched_index;
  assign sched.block      = sched_block;
  assign sched.pair       = sched_pair;
  assign sched.gap        = sched_gap;
  assign sched.gap_cycle  = sched_gap_cycle;
  assign sched.write_back = sched_write_back;
  assign sched.wb_slot    = sched_wb_slot;
  assign sched.load_slot  = sched_load_slot;
  assign sched.load_block = sched_load_block;
  assign sched.done       = sched_done;
  assign sched.done_block = sched_done_block;

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
    assign chan_load[lane]             = chans[lane].load;
    assign chan_load_channel[lane]     = chans[lane].load_channel;
    assign chan_load_block[lane]       = chans[lane].load_block;
    assign chan_load_state_valid[lane] = chans[lane].load_state_valid;
    assign chan_load_state[lane]       = chans[lane].load_state;
    assign chan_load_cfg[lane]         = chans[lane].load_cfg;
    assign chan_load_run[lane]         = chans[lane].load_run;
    assign chan_load_commit[lane]      = chans[lane].load_commit;
    assign chans[lane].state           = chan_state[lane];
    assign chans[lane].started         = chan_started[lane];
    assign chans[lane].missed          = chan_missed[lane];
  end

  assign cfg.req           = cfg_req;
  assign cfg.write         = cfg_write;
  assign cfg.fetch         = cfg_fetch;
  assign cfg.channel       = cfg_channel;
  assign cfg.word          = cfg_word;
  assign cfg.wdata         = cfg_wdata;
  assign cfg_ack           = cfg.ack;
  assign cfg_rdata         = cfg.rdata;
  assign cfg_config        = cfg.cfg;
  assign cfg.cmd_valid     = cfg_cmd_valid;
  assign cfg.cmd           = cfg_cmd;
  assign cfg.cmd_channel   = cfg_cmd_channel;
  assign cfg.cmd_stamp     = cfg_cmd_stamp;
  assign cfg.cmd_words     = cfg_cmd_words;
  assign cfg_event_valid   = cfg.event_valid;
  assign cfg_event_channel = cfg.event_channel;
  assign cfg_event_started = cfg.event_started;
  assign cfg_event_missed  = cfg.event_missed;

  pa_trk_chanmem #(
      .GROUP(GROUP)
  ) u_chanmem (
      .clk  (clk),
      .rst_n(rst_n),
      .sched(sched.chanmem),
      .chans(chans),
      .cfg  (cfg.memory)
  );
endmodule
