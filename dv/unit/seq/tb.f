// Unit testbench of the sweep sequencer
rtl/pkg/pa_pkg.sv
rtl/if/pa_sched_if.sv
rtl/if/pa_preload_if.sv
rtl/if/pa_pass_if.sv
rtl/if/pa_job_if.sv
rtl/ctrl/pa_seq_grid.sv
rtl/ctrl/pa_seq_schedule.sv
rtl/ctrl/pa_seq_preload.sv
rtl/ctrl/pa_seq.sv
dv/sva/pa_seq_sva.sv
dv/unit/seq/tb_seq.sv
