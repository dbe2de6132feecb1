// ============================================================================
// pa_mit_notch_if.sv : settings, live state and snapshots of one notch stage
// ============================================================================

// cfg holds the pending settings, which the stage loads as the apply mark
// passes it. load is a one-cycle strobe of an immediate apply. lock_changed
// is a one-cycle strobe when the lock state changes.
interface pa_mit_notch_if;
  import pa_mit_pkg::*;

  pa_mit_notch_cfg_t cfg;
  logic              port_enable;
  logic              load;
  pa_mit_z_t         z;
  logic              locked;
  logic              lock_changed;
  pa_mit_notch_fig_t snapshot;

  modport ctrl(
      output cfg,
      output port_enable,
      output load,
      input  z,
      input  locked,
      input  lock_changed,
      input  snapshot
  );

  modport unit(
      input  cfg,
      input  port_enable,
      input  load,
      output z,
      output locked,
      output lock_changed,
      output snapshot
  );

endinterface
