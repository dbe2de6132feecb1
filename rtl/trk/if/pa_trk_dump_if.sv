// ============================================================================
// pa_trk_dump_if.sv : raw interval sums from a lane's dump register
// ============================================================================

// valid holds until the combiner's one-cycle take.
interface pa_trk_dump_if;
  import pa_trk_pkg::*;

  logic         valid;
  pa_trk_dump_t dump;
  logic         take;

  modport lane(output valid, output dump, input take);

  modport comb(input valid, input dump, output take);

  modport monitor(input valid, input dump, input take);
endinterface
