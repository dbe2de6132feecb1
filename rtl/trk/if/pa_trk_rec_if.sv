// ============================================================================
// pa_trk_rec_if.sv : finished records into the record FIFO
// ============================================================================

// A record comes at most once in four cycles and is never held back.
interface pa_trk_rec_if;
  import pa_trk_pkg::*;

  logic                           valid;
  pa_trk_record_t                 data;
  logic           [CHANNEL_W-1:0] channel;

  modport comb(output valid, output data, output channel);

  modport record(input valid, input data, input channel);

  modport monitor(input valid, input data, input channel);
endinterface
