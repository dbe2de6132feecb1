// ============================================================================
// pa_fecfg_if.sv : per-port front end settings
// ============================================================================

// The taps are the register file's own flops. A bank is written only while
// no queued or running job names it, so the front end reads them directly.
interface pa_fecfg_if;
  import pa_pkg::*;

  pa_blank_cfg_t                                     blank_cfg;
  logic [COUNT_W-1:0]                                blank_count;
  logic [NUM_BANKS-1:0][MAX_TAPS-1:0][TAP_W-1:0]     taps;
  logic [NUM_BANKS-1:0][TAP_IDX_W-1:0]               ntaps_m1;

  modport control(
      output blank_cfg,
      input  blank_count,
      output taps,
      output ntaps_m1
  );

  modport frontend(
      input  blank_cfg,
      output blank_count,
      input  taps,
      input  ntaps_m1
  );
endinterface
