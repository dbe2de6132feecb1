// Unit testbench of pa_ctrl_regs, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/if/pa_apb_if.sv
rtl/if/pa_fecfg_if.sv
rtl/if/pa_codewr_if.sv
rtl/if/pa_job_if.sv
rtl/if/pa_result_if.sv
rtl/ctrl/pa_job_stage.sv
rtl/ctrl/pa_job_queue.sv
rtl/ctrl/pa_port_regs.sv
rtl/ctrl/pa_ctrl_regs.sv
dv/sva/pa_ctrl_regs_sva.sv
dv/unit/ctrl_regs/tb_ctrl_regs.sv
