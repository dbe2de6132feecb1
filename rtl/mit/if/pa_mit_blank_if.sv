// ============================================================================
// pa_mit_blank_if.sv : settings, snapshots and events of one blanker
// ============================================================================

// cfg holds the pending settings, which the blanker loads as the apply mark
// passes its input and its output. load is a one-cycle strobe of an
// immediate apply: the blanker loads cfg at once and empties its delay line.
interface pa_mit_blank_if;
  import pa_mit_pkg::*;

  pa_mit_blank_cfg_t cfg;
  logic              port_enable;
  logic              load;
  pa_mit_blank_fig_t snapshot;
  logic              run_ended;

  modport ctrl(
      output cfg,
      output port_enable,
      output load,
      input  snapshot,
      input  run_ended
  );

  modport unit(
      input  cfg,
      input  port_enable,
      input  load,
      output snapshot,
      output run_ended
  );

endinterface
