// ============================================================================
// pa_trk_lane_unit.sv : flat-port wrapper of pa_trk_lane for layout
// ============================================================================
module pa_trk_lane_unit
  import pa_trk_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Schedule
    input  logic           [      COUNT_W-1:0]                  sched_count,
    input  logic                                                sched_rate_error,
    input  logic                                                sched_proc,
    input  logic           [       SLOT_W-1:0]                  sched_slot,
    input  logic           [       PAIR_W-1:0]                  sched_index,
    input  logic           [      BLOCK_W-1:0]                  sched_block,
    input  pa_trk_pair_t                                        sched_pair,
    input  logic                                                sched_gap,
    input  logic           [        GAP_W-1:0]                  sched_gap_cycle,
    input  logic                                                sched_write_back,
    input  logic           [       SLOT_W-1:0]                  sched_wb_slot,
    input  logic           [       SLOT_W-1:0]                  sched_load_slot,
    input  logic           [      BLOCK_W-1:0]                  sched_load_block,
    input  logic                                                sched_done,
    input  logic           [      BLOCK_W-1:0]                  sched_done_block,
    // Channel swap
    input  logic                                                chan_load,
    input  logic           [    CHANNEL_W-1:0]                  chan_load_channel,
    input  logic           [      BLOCK_W-1:0]                  chan_load_block,
    input  logic                                                chan_load_state_valid,
    input  logic           [      STATE_W-1:0]                  chan_load_state,
    input  pa_trk_cfg_t                                         chan_load_cfg,
    input  pa_trk_run_t                                         chan_load_run,
    input  pa_trk_commit_t                                      chan_load_commit,
    output logic           [      STATE_W-1:0]                  chan_state,
    output logic                                                chan_started,
    output logic                                                chan_missed,
    // Code fetches
    output logic           [FETCH_SOURCES-1:0]                  fetch_req,
    output logic           [FETCH_SOURCES-1:0][CODE_ADDR_W-1:0] fetch_addr,
    input  logic           [FETCH_SOURCES-1:0]                  fetch_gnt,
    input  logic                                                fetch_rvalid,
    input  logic           [     SOURCE_W-1:0]                  fetch_rsource,
    input  logic           [             31:0]                  fetch_rdata,
    // Dump
    output logic                                                dump_valid,
    output pa_trk_dump_t                                        dump_data,
    input  logic                                                dump_take,
    // Code families
    input  pa_trk_family_t [ NUM_FAMILIES-1:0]                  families
);
  pa_trk_sched_if sched ();
  pa_trk_chan_if chan ();
  pa_trk_fetch_if fetch ();
  pa_trk_dump_if dump ();
  pa_trk_family_if family ();

  assign sched.count           = sched_count;
  assign sched.rate_error      = sched_rate_error;
  assign sched.proc            = sched_proc;
  assign sched.slot            = sched_slot;
  assign sched.index           = sched_index;
  assign sched.block           = sched_block;
  assign sched.pair            = sched_pair;
  assign sched.gap             = sched_gap;
  assign sched.gap_cycle       = sched_gap_cycle;
  assign sched.write_back      = sched_write_back;
  assign sched.wb_slot         = sched_wb_slot;
  assign sched.load_slot       = sched_load_slot;
  assign sched.load_block      = sched_load_block;
  assign sched.done            = sched_done;
  assign sched.done_block      = sched_done_block;

  assign chan.load             = chan_load;
  assign chan.load_channel     = chan_load_channel;
  assign chan.load_block       = chan_load_block;
  assign chan.load_state_valid = chan_load_state_valid;
  assign chan.load_state       = chan_load_state;
  assign chan.load_cfg         = chan_load_cfg;
  assign chan.load_run         = chan_load_run;
  assign chan.load_commit      = chan_load_commit;
  assign chan_state            = chan.state;
  assign chan_started          = chan.started;
  assign chan_missed           = chan.missed;

  assign fetch_req             = fetch.req;
  assign fetch_addr            = fetch.addr;
  assign fetch.gnt             = fetch_gnt;
  assign fetch.rvalid          = fetch_rvalid;
  assign fetch.rsource         = fetch_rsource;
  assign fetch.rdata           = fetch_rdata;

  assign dump_valid            = dump.valid;
  assign dump_data             = dump.dump;
  assign dump.take             = dump_take;

  assign family.families       = families;

  pa_trk_lane u_lane (
      .clk   (clk),
      .rst_n (rst_n),
      .sched (sched.lane),
      .chan  (chan.lane),
      .fetch (fetch.lane),
      .dump  (dump.lane),
      .family(family.lane)
  );
endmodule
