// ============================================================================
// pa_fecfg_if.sv : per-port front end settings
// ============================================================================

interface pa_fecfg_if;
  import pa_pkg::*;

  pa_blank_cfg_t                     blank_cfg;
  logic [COUNT_W-1:0]                blank_count;
  logic                              tap_write;
  logic                              tap_bank;
  logic [TAP_IDX_W-1:0]              tap_index;
  logic signed [TAP_W-1:0]           tap_value;
  logic [NUM_BANKS-1:0][TAP_IDX_W-1:0] ntaps_m1;

  modport control(
      output blank_cfg,
      input  blank_count,
      output tap_write,
      output tap_bank,
      output tap_index,
      output tap_value,
      output ntaps_m1
  );

  modport frontend(
      input  blank_cfg,
      output blank_count,
      input  tap_write,
      input  tap_bank,
      input  tap_index,
      input  tap_value,
      input  ntaps_m1
  );
endinterface
