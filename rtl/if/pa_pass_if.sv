// ============================================================================
// pa_pass_if.sv : pass records and job settings for the filter
// ============================================================================

// The sequencer pushes one record per pass, at the pass's last selection or
// at the end token. Job settings sit in two context slots; the filter latches
// the slot named by the first sample of each job.
interface pa_pass_if;
  import pa_pkg::*;

  logic        record_valid;
  pa_passrec_t record;
  pa_mfcfg_t   [1:0] context_cfg;
  logic        job_end;

  modport control(
      output record_valid,
      output record,
      output context_cfg,
      input  job_end
  );

  modport filter(
      input  record_valid,
      input  record,
      input  context_cfg,
      output job_end
  );

  modport monitor(
      input record_valid,
      input record,
      input context_cfg,
      input job_end
  );
endinterface
