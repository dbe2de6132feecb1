// ============================================================================
// pa_trk_head_if.sv : head record, count, pop and lost mask
// ============================================================================

// pop comes only with head_valid. lost_clear clears the bits it holds.
interface pa_trk_head_if;
  import pa_trk_pkg::*;

  logic                              head_valid;
  pa_trk_record_t                    head;
  logic           [ REC_COUNT_W-1:0] count;
  logic                              pop;
  logic           [NUM_CHANNELS-1:0] lost;
  logic           [NUM_CHANNELS-1:0] lost_clear;
  logic                              overflow;

  modport record(
      output head_valid,
      output head,
      output count,
      input pop,
      output lost,
      input lost_clear,
      output overflow
  );

  modport ctrl(
      input head_valid,
      input head,
      input count,
      output pop,
      input lost,
      output lost_clear,
      input overflow
  );

  modport monitor(
      input head_valid,
      input head,
      input count,
      input pop,
      input lost,
      input lost_clear,
      input overflow
  );
endinterface
