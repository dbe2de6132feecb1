// ============================================================================
// pa_mit_requant_if.sv : settings, gain and snapshots of one requantizer
// ============================================================================

// cfg holds the pending settings, which the requantizer loads as the apply
// mark passes it. load is a one-cycle strobe of an immediate apply.
interface pa_mit_requant_if;
  import pa_mit_pkg::*;

  pa_mit_requant_cfg_t      cfg;
  logic                     port_enable;
  logic                     load;
  logic signed [GAIN_W-1:0] gain;
  pa_mit_requant_fig_t      snapshot;

  modport ctrl(
      output cfg,
      output port_enable,
      output load,
      input  gain,
      input  snapshot
  );

  modport unit(
      input  cfg,
      input  port_enable,
      input  load,
      output gain,
      output snapshot
  );

endinterface
