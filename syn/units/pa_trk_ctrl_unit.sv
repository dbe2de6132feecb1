// ============================================================================
// pa_trk_ctrl_unit.sv : flat-port wrapper of pa_trk_ctrl for layout
// ============================================================================
module pa_trk_ctrl_unit
  import pa_trk_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    // APB4 completer
    input  logic                                              apb_psel,
    input  logic                                              apb_penable,
    input  logic                                              apb_pwrite,
    input  logic           [      ADDR_W-1:0]                 apb_paddr,
    input  logic           [            31:0]                 apb_pwdata,
    input  logic           [             3:0]                 apb_pstrb,
    input  logic           [             2:0]                 apb_pprot,
    output logic                                              apb_pready,
    output logic           [            31:0]                 apb_prdata,
    output logic                                              apb_pslverr,
    // Schedule
    input  logic           [     COUNT_W-1:0]                 sched_count,
    input  logic                                              sched_rate_error,
    input  logic                                              sched_proc,
    input  logic           [      SLOT_W-1:0]                 sched_slot,
    input  logic           [      PAIR_W-1:0]                 sched_index,
    input  logic           [     BLOCK_W-1:0]                 sched_block,
    input  pa_trk_pair_t                                      sched_pair,
    input  logic                                              sched_gap,
    input  logic           [       GAP_W-1:0]                 sched_gap_cycle,
    input  logic                                              sched_write_back,
    input  logic           [      SLOT_W-1:0]                 sched_wb_slot,
    input  logic           [      SLOT_W-1:0]                 sched_load_slot,
    input  logic           [     BLOCK_W-1:0]                 sched_load_block,
    input  logic                                              sched_done,
    input  logic           [     BLOCK_W-1:0]                 sched_done_block,
    // Configuration, commands and events of every group
    output logic           [  NUM_GROUPS-1:0]                 cfg_req,
    output logic           [  NUM_GROUPS-1:0]                 cfg_write,
    output logic           [  NUM_GROUPS-1:0]                 cfg_fetch,
    output logic           [  NUM_GROUPS-1:0][GROUP_CH_W-1:0] cfg_channel,
    output logic           [  NUM_GROUPS-1:0][CFG_WORD_W-1:0] cfg_word,
    output logic           [  NUM_GROUPS-1:0][          31:0] cfg_wdata,
    input  logic           [  NUM_GROUPS-1:0]                 cfg_ack,
    input  logic           [  NUM_GROUPS-1:0][          31:0] cfg_rdata,
    input  pa_trk_cfg_t    [  NUM_GROUPS-1:0]                 cfg_config,
    output logic           [  NUM_GROUPS-1:0]                 cfg_cmd_valid,
    output pa_trk_cmd_e    [  NUM_GROUPS-1:0]                 cfg_cmd,
    output logic           [  NUM_GROUPS-1:0][GROUP_CH_W-1:0] cfg_cmd_channel,
    output logic           [  NUM_GROUPS-1:0][   STAMP_W-1:0] cfg_cmd_stamp,
    output pa_trk_words_t  [  NUM_GROUPS-1:0]                 cfg_cmd_words,
    input  logic           [  NUM_GROUPS-1:0]                 cfg_event_valid,
    input  logic           [  NUM_GROUPS-1:0][GROUP_CH_W-1:0] cfg_event_channel,
    input  logic           [  NUM_GROUPS-1:0]                 cfg_event_started,
    input  logic           [  NUM_GROUPS-1:0]                 cfg_event_missed,
    // Host accesses to the code RAM
    output logic                                              hostcode_req,
    output logic                                              hostcode_write,
    output logic           [ CODE_ADDR_W-1:0]                 hostcode_addr,
    output logic           [            31:0]                 hostcode_wdata,
    input  logic                                              hostcode_ack,
    input  logic           [            31:0]                 hostcode_rdata,
    // Record head
    input  logic                                              head_valid,
    input  pa_trk_record_t                                    head_data,
    input  logic           [ REC_COUNT_W-1:0]                 head_count,
    output logic                                              head_pop,
    input  logic           [NUM_CHANNELS-1:0]                 head_lost,
    output logic           [NUM_CHANNELS-1:0]                 lost_clear,
    input  logic                                              head_overflow,
    // Code families
    output pa_trk_family_t [NUM_FAMILIES-1:0]                 families,
    // Interrupt
    output logic                                              irq
);
  pa_apb_if apb ();
  pa_trk_sched_if sched ();
  pa_trk_cfg_if cfgs[NUM_GROUPS] ();
  pa_trk_hostcode_if code ();
  pa_trk_head_if head ();
  pa_trk_family_if family ();

  assign apb.psel         = apb_psel;
  assign apb.penable      = apb_penable;
  assign apb.pwrite       = apb_pwrite;
  assign apb.paddr        = apb_paddr;
  assign apb.pwdata       = apb_pwdata;
  assign apb.pstrb        = apb_pstrb;
  assign apb.pprot        = apb_pprot;
  assign apb_pready       = apb.pready;
  assign apb_prdata       = apb.prdata;
  assign apb_pslverr      = apb.pslverr;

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

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    assign cfg_req[group]            = cfgs[group].req;
    assign cfg_write[group]          = cfgs[group].write;
    assign cfg_fetch[group]          = cfgs[group].fetch;
    assign cfg_channel[group]        = cfgs[group].channel;
    assign cfg_word[group]           = cfgs[group].word;
    assign cfg_wdata[group]          = cfgs[group].wdata;
    assign cfgs[group].ack           = cfg_ack[group];
    assign cfgs[group].rdata         = cfg_rdata[group];
    assign cfgs[group].cfg           = cfg_config[group];
    assign cfg_cmd_valid[group]      = cfgs[group].cmd_valid;
    assign cfg_cmd[group]            = cfgs[group].cmd;
    assign cfg_cmd_channel[group]    = cfgs[group].cmd_channel;
    assign cfg_cmd_stamp[group]      = cfgs[group].cmd_stamp;
    assign cfg_cmd_words[group]      = cfgs[group].cmd_words;
    assign cfgs[group].event_valid   = cfg_event_valid[group];
    assign cfgs[group].event_channel = cfg_event_channel[group];
    assign cfgs[group].event_started = cfg_event_started[group];
    assign cfgs[group].event_missed  = cfg_event_missed[group];
  end

  assign hostcode_req    = code.req;
  assign hostcode_write  = code.write;
  assign hostcode_addr   = code.addr;
  assign hostcode_wdata  = code.wdata;
  assign code.ack        = hostcode_ack;
  assign code.rdata      = hostcode_rdata;

  assign head.head_valid = head_valid;
  assign head.head       = head_data;
  assign head.count      = head_count;
  assign head_pop        = head.pop;
  assign head.lost       = head_lost;
  assign lost_clear      = head.lost_clear;
  assign head.overflow   = head_overflow;

  assign families        = family.families;

  pa_trk_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb.completer),
      .sched (sched.ctrl),
      .cfgs  (cfgs),
      .code  (code.host),
      .head  (head.ctrl),
      .family(family.ctrl),
      .irq   (irq)
  );
endmodule
