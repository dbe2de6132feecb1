// ============================================================================
// pa_trk_cfg_if.sv : configuration, commands and events of one group
// ============================================================================

// An access (req with write, fetch or neither for a read) holds until the
// one-cycle ack. A fetch returns the whole configuration in cfg. A command
// is a one-cycle strobe. An event reports, at a channel's write-back, that
// it started running or missed its start in the block just processed.
interface pa_trk_cfg_if;
  import pa_trk_pkg::*;

  logic                           req;
  logic                           write;
  logic                           fetch;
  logic          [GROUP_CH_W-1:0] channel;
  logic          [CFG_WORD_W-1:0] word;
  logic          [          31:0] wdata;
  logic                           ack;
  logic          [          31:0] rdata;
  pa_trk_cfg_t                    cfg;
  logic                           cmd_valid;
  pa_trk_cmd_e                    cmd;
  logic          [GROUP_CH_W-1:0] cmd_channel;
  logic          [   STAMP_W-1:0] cmd_stamp;
  pa_trk_words_t                  cmd_words;
  logic                           event_valid;
  logic          [GROUP_CH_W-1:0] event_channel;
  logic                           event_started;
  logic                           event_missed;

  modport ctrl(
      output req,
      output write,
      output fetch,
      output channel,
      output word,
      output wdata,
      input ack,
      input rdata,
      input cfg,
      output cmd_valid,
      output cmd,
      output cmd_channel,
      output cmd_stamp,
      output cmd_words,
      input event_valid,
      input event_channel,
      input event_started,
      input event_missed
  );

  modport memory(
      input req,
      input write,
      input fetch,
      input channel,
      input word,
      input wdata,
      output ack,
      output rdata,
      output cfg,
      input cmd_valid,
      input cmd,
      input cmd_channel,
      input cmd_stamp,
      input cmd_words,
      output event_valid,
      output event_channel,
      output event_started,
      output event_missed
  );

  modport monitor(
      input req,
      input write,
      input fetch,
      input channel,
      input word,
      input wdata,
      input ack,
      input rdata,
      input cfg,
      input cmd_valid,
      input cmd,
      input cmd_channel,
      input cmd_stamp,
      input cmd_words,
      input event_valid,
      input event_channel,
      input event_started,
      input event_missed
  );
endinterface
