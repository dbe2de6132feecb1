// ============================================================================
// pa_trk_chan_if.sv : channel swap between a lane and its group memory
// ============================================================================

// load is a one-cycle strobe with the next channel's stored state (all zero
// when load_state_valid is low), configuration, run commands and commit row.
// The memory samples state in the lane's two write-back cycles, and started
// and missed in the first of them.
interface pa_trk_chan_if;
  import pa_trk_pkg::*;

  logic                           load;
  logic           [CHANNEL_W-1:0] load_channel;
  logic           [  BLOCK_W-1:0] load_block;
  logic                           load_state_valid;
  logic           [  STATE_W-1:0] load_state;
  pa_trk_cfg_t                    load_cfg;
  pa_trk_run_t                    load_run;
  pa_trk_commit_t                 load_commit;
  logic           [  STATE_W-1:0] state;
  logic                           started;
  logic                           missed;

  modport memory(
      output load,
      output load_channel,
      output load_block,
      output load_state_valid,
      output load_state,
      output load_cfg,
      output load_run,
      output load_commit,
      input state,
      input started,
      input missed
  );

  modport lane(
      input load,
      input load_channel,
      input load_block,
      input load_state_valid,
      input load_state,
      input load_cfg,
      input load_run,
      input load_commit,
      output state,
      output started,
      output missed
  );

  modport monitor(
      input load,
      input load_channel,
      input load_block,
      input load_state_valid,
      input load_state,
      input load_cfg,
      input load_run,
      input load_commit,
      input state,
      input started,
      input missed
  );
endinterface
