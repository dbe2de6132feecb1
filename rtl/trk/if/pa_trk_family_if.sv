// ============================================================================
// pa_trk_family_if.sv : code family table
// ============================================================================

interface pa_trk_family_if;
  import pa_trk_pkg::*;

  pa_trk_family_t [NUM_FAMILIES-1:0] families;

  modport ctrl(output families);

  modport lane(input families);

  modport monitor(input families);
endinterface
