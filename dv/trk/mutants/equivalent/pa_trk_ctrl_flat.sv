// ============================================================================
// pa_trk_ctrl_flat.sv : flat-port wrapper of pa_trk_ctrl for proofs
// ============================================================================
module pa_trk_ctrl_flat
  import pa_trk_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    // APB4 completer
    input  logic                                                apb_psel,
    input  logic                                                apb_penable,
    input  logic                                                apb_pwrite,
    input  logic           [       ADDR_W-1:0]                  apb_paddr,
    input  logic           [             31:0]                  apb_pwdata,
    input  logic           [              3:0]                  apb_pstrb,
    input  logic           [              2:0]                  apb_pprot,
    output logic                                                apb_pready,
    output logic           [             31:0]                  apb_prdata,
    output logic                                                apb_pslverr,
    // Schedule
    input  logic           [      COUNT_W-1:0]                  sched_count,
    input  logic                                                sched_rate_error,
    input  logic                                                sched_done,
    input  logic           [      BLOCK_W-1:0]                  sched_done_block,
    // Group memories
    output logic           [   NUM_GROUPS-1:0]                  cfg_req,
    output logic           [   NUM_GROUPS-1:0]                  cfg_write,
    output logic           [   NUM_GROUPS-1:0]                  cfg_fetch,
    output logic           [   NUM_GROUPS-1:0][ GROUP_CH_W-1:0] cfg_channel,
    output logic           [   NUM_GROUPS-1:0][ CFG_WORD_W-1:0] cfg_word,
    output logic           [   NUM_GROUPS-1:0][           31:0] cfg_wdata,
    input  logic           [   NUM_GROUPS-1:0]                  cfg_ack,
    input  logic           [   NUM_GROUPS-1:0][           31:0] cfg_rdata,
    input  pa_trk_cfg_t    [   NUM_GROUPS-1:0]                  cfg_cfg,
    output logic           [   NUM_GROUPS-1:0]                  cfg_cmd_valid,
    output pa_trk_cmd_e    [   NUM_GROUPS-1:0]                  cfg_cmd,
    output logic           [   NUM_GROUPS-1:0][ GROUP_CH_W-1:0] cfg_cmd_channel,
    output logic           [   NUM_GROUPS-1:0][    STAMP_W-1:0] cfg_cmd_stamp,
    output pa_trk_words_t  [   NUM_GROUPS-1:0]                  cfg_cmd_words,
    input  logic           [   NUM_GROUPS-1:0]                  cfg_event_valid,
    input  logic           [   NUM_GROUPS-1:0][ GROUP_CH_W-1:0] cfg_event_channel,
    input  logic           [   NUM_GROUPS-1:0]                  cfg_event_started,
    input  logic           [   NUM_GROUPS-1:0]                  cfg_event_missed,
    // Host code port
    output logic                                                code_req,
    output logic                                                code_write,
    output logic           [  CODE_ADDR_W-1:0]                  code_addr,
    output logic           [             31:0]                  code_wdata,
    input  logic                                                code_ack,
    input  logic           [             31:0]                  code_rdata,
    // Head record
    input  logic                                                head_head_valid,
    input  pa_trk_record_t                                      head_head,
    input  logic           [  REC_COUNT_W-1:0]                  head_count,
    output logic                                                head_pop,
    input  logic           [ NUM_CHANNELS-1:0]                  head_lost,
    output logic           [ NUM_CHANNELS-1:0]                  head_lost_clear,
    input  logic                                                head_overflow,
    // Family table
    output pa_trk_family_t [ NUM_FAMILIES-1:0]                  families,
    // Interrupt
    output logic                                                irq
);
  pa_apb_if apb ();
  pa_trk_sched_if sched ();
  pa_trk_cfg_if cfgs[NUM_GROUPS] ();
  pa_trk_hostcode_if code ();
  pa_trk_head_if record_head ();
  pa_trk_family_if family ();

  // ---- APB ----
  assign apb.psel               = apb_psel;
  assign apb.penable            = apb_penable;
  assign apb.pwrite             = apb_pwrite;
  assign apb.paddr              = apb_paddr;
  assign apb.pwdata             = apb_pwdata;
  assign apb.pstrb              = apb_pstrb;
  assign apb.pprot              = apb_pprot;
  assign apb_pready             = apb.pready;
  assign apb_prdata             = apb.prdata;
  assign apb_pslverr            = apb.pslverr;

  // ---- Schedule ----
  assign sched.count            = sched_count;
  assign sched.rate_error       = sched_rate_error;
  assign sched.done             = sched_done;
  assign sched.done_block       = sched_done_block;

  // ---- Group memories ----
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign cfg_req[g]            = cfgs[g].req;
    assign cfg_write[g]          = cfgs[g].write;
    assign cfg_fetch[g]          = cfgs[g].fetch;
    assign cfg_channel[g]        = cfgs[g].channel;
    assign cfg_word[g]           = cfgs[g].word;
    assign cfg_wdata[g]          = cfgs[g].wdata;
    assign cfgs[g].ack           = cfg_ack[g];
    assign cfgs[g].rdata         = cfg_rdata[g];
    assign cfgs[g].cfg           = cfg_cfg[g];
    assign cfg_cmd_valid[g]      = cfgs[g].cmd_valid;
    assign cfg_cmd[g]            = cfgs[g].cmd;
    assign cfg_cmd_channel[g]    = cfgs[g].cmd_channel;
    assign cfg_cmd_stamp[g]      = cfgs[g].cmd_stamp;
    assign cfg_cmd_words[g]      = cfgs[g].cmd_words;
    assign cfgs[g].event_valid   = cfg_event_valid[g];
    assign cfgs[g].event_channel = cfg_event_channel[g];
    assign cfgs[g].event_started = cfg_event_started[g];
    assign cfgs[g].event_missed  = cfg_event_missed[g];
  end

  // ---- Code, head and family ----
  assign code_req               = code.req;
  assign code_write             = code.write;
  assign code_addr              = code.addr;
  assign code_wdata             = code.wdata;
  assign code.ack               = code_ack;
  assign code.rdata             = code_rdata;

  assign record_head.head_valid = head_head_valid;
  assign record_head.head       = head_head;
  assign record_head.count      = head_count;
  assign head_pop               = record_head.pop;
  assign record_head.lost       = head_lost;
  assign head_lost_clear        = record_head.lost_clear;
  assign record_head.overflow   = head_overflow;

  assign families               = family.families;

  pa_trk_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb.completer),
      .sched (sched.ctrl),
      .cfgs  (cfgs),
      .code  (code.host),
      .head  (record_head.ctrl),
      .family(family.ctrl),
      .irq   (irq)
  );
endmodule
