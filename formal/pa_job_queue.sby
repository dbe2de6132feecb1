# ============================================================================
# pa_job_queue.sby : job queue order and occupancy
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pa_pkg.sv pa_job_queue.sv pa_job_queue_formal.sv --top pa_job_queue_formal
prep -top pa_job_queue_formal

[files]
rtl/pkg/pa_pkg.sv
rtl/ctrl/pa_job_queue.sv
formal/pa_job_queue_formal.sv
