// ============================================================================
// pa_preload_if.sv : preload of the standby replica window
// ============================================================================

// A preload request restarts the standby generator, abandoning any load in
// progress. Done stays high until the filter swaps the standby window in,
// which the swapped pulse reports.
interface pa_preload_if;
  import pa_pkg::*;

  logic       request;
  pa_precfg_t cfg;
  logic       done;
  logic       swapped;

  modport control(
      output request,
      output cfg,
      input  done,
      input  swapped
  );

  modport code(
      input  request,
      input  cfg,
      output done,
      output swapped
  );

  modport monitor(
      input request,
      input cfg,
      input done,
      input swapped
  );
endinterface
