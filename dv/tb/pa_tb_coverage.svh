// ============================================================================
// pa_tb_coverage.svh : cover points of the top-level test plan
// ============================================================================

// Covergroups sit in the module, not in a class, so that the coverage data
// names each group as the source does.
typedef enum int {
  COLLIDE_SUBMIT_START,
  COLLIDE_FLUSH_START,
  COLLIDE_ABORT_LAST,
  COLLIDE_ABORT_AFTER_LAST,
  COLLIDE_POP_ENTRY_EMPTY,
  COLLIDE_POP_ENTRY_HELD,
  COLLIDE_IRQ_SET
} pa_tb_collision_e;

// ---- Accepted jobs ----
covergroup pa_tb_job_cg with function sample (
    int mode, int npart, int k_m1, int presum, int tap_bank, int excl, int passes
);
  cp_mode: coverpoint mode {
    bins bpsk10 = {MODE_BPSK10};
    bins bpsk1 = {MODE_BPSK1};
    bins boc_direct = {MODE_BOC_DIR};
    bins boc_sideband = {MODE_BOC_SIDE};
  }
  cp_npart: coverpoint npart {bins partials[] = {[MIN_PARTIALS : MAX_PARTIALS]};}
  cp_intervals: coverpoint k_m1 {
    bins one = {0}; bins two_to_four = {[1 : 3]}; bins five_or_more = {[4 : 63]};
  }
  cp_presum: coverpoint presum {bins groups[] = {[0 : 3]};}
  cp_bank: coverpoint tap_bank {bins banks[] = {[0 : 1]};}
  cp_excl: coverpoint excl {bins none = {0}; bins narrow = {[1 : 3]}; bins wide = {[4 : 15]};}
  cp_passes: coverpoint passes {bins one = {1}; bins several = {[2 : 65536]};}
  mode_bank: cross cp_mode, cp_bank;
endgroup

// ---- Reports ----
covergroup pa_tb_report_cg with function sample (pa_tb_report report);
  cp_npeaks: coverpoint report.npeaks {bins peaks[] = {[0 : 4]};}
  cp_last: coverpoint report.last {bins set = {1};}
  cp_aborted: coverpoint report.aborted {bins set = {1};}
  cp_overrun: coverpoint report.overrun {bins set = {1};}
  cp_acc_sat: coverpoint report.acc_sat {bins set = {1};}
  cp_dump_clip: coverpoint report.dump_clip {bins set = {1};}
  cp_nc_sat: coverpoint report.nc_sat {bins set = {1};}
endgroup

// ---- Refusals ----
covergroup pa_tb_error_cg with function sample (int code);
  cp_code: coverpoint code {
    bins queue_full = {ERR_QUEUE_FULL};
    bins range = {ERR_RANGE};
    bins absent = {ERR_ABSENT};
    bins code_busy = {ERR_CODE_BUSY};
    bins bank_busy = {ERR_BANK_BUSY};
    bins pop_empty = {ERR_POP_EMPTY};
    bins abort_seq = {ERR_ABORT_SEQ};
    bins address = {ERR_ADDRESS};
  }
endgroup

// ---- Same-cycle requests ----
covergroup pa_tb_collision_cg with function sample (pa_tb_collision_e kind);
  cp_kind: coverpoint kind {
    bins submit_at_start = {COLLIDE_SUBMIT_START};
    bins flush_at_start = {COLLIDE_FLUSH_START};
    bins abort_at_last = {COLLIDE_ABORT_LAST};
    bins abort_after_last = {COLLIDE_ABORT_AFTER_LAST};
    bins pop_at_entry_empty = {COLLIDE_POP_ENTRY_EMPTY};
    bins pop_at_entry_held = {COLLIDE_POP_ENTRY_HELD};
    bins irq_clear_at_set = {COLLIDE_IRQ_SET};
  }
endgroup

pa_tb_job_cg job_coverage = new();
pa_tb_report_cg report_coverage = new();
pa_tb_error_cg error_coverage = new();
pa_tb_collision_cg collision_coverage = new();

// Jobs, reports and refusals of the whole run, sampled once at its end
function automatic void sample_coverage();
  foreach (host.submitted[j]) begin
    pa_tb_job job = host.submitted[j];
    job_coverage.sample(job.mode, job.npart, job.k_m1, job.presum, job.tap_bank, job.excl,
                        job.passes());
  end
  foreach (scoreboard.all_reports[r]) report_coverage.sample(scoreboard.all_reports[r]);
  foreach (host.error_codes[e]) error_coverage.sample(host.error_codes[e]);
endfunction
