// ============================================================================
// pa_trk_rec_if.sv : finished records into the record FIFO
// ============================================================================

// A record comes at most once in four cycles and is never held back.
interface pa_trk_rec_if;
  import pa_trk_pkg::*;

  logic                           valid;
  pa_trk_record_t                 record;
  logic           [CHANNEL_W-1:0] channel;

  modport comb(output valid, output record, output channel);

  modport record(input valid, input record, input channel);

  modport monitor(input valid, input record, input channel);
endinterface
