// Synthesizable sources of pa_top, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/if/pa_apb_if.sv
rtl/if/pa_sched_if.sv
rtl/if/pa_fecfg_if.sv
rtl/if/pa_sample_if.sv
rtl/if/pa_window_if.sv
rtl/if/pa_codewr_if.sv
rtl/if/pa_preload_if.sv
rtl/if/pa_pass_if.sv
rtl/if/pa_dump_if.sv
rtl/if/pa_bin_if.sv
rtl/if/pa_cell_if.sv
rtl/if/pa_result_if.sv
rtl/if/pa_job_if.sv
rtl/ram/pa_ram_sp.sv
rtl/ram/pa_ram_1r1w.sv
rtl/frontend/pa_blanker.sv
rtl/frontend/pa_carrier_nco.sv
rtl/frontend/pa_resampler.sv
rtl/frontend/pa_wipeoff.sv
rtl/frontend/pa_presum.sv
rtl/frontend/pa_fir.sv
rtl/frontend/pa_index_counter.sv
rtl/frontend/pa_frontend.sv
rtl/mf/pa_mf_fifo.sv
rtl/mf/pa_mf_lane.sv
rtl/mf/pa_mf_datapath.sv
rtl/mf/pa_mf.sv
rtl/fft/pa_fft_bf.sv
rtl/fft/pa_fft_twiddle.sv
rtl/fft/pa_fft_sdf.sv
rtl/fft/pa_fft_reader.sv
rtl/fft/pa_fft.sv
rtl/nc/pa_nc.sv
rtl/code/pa_code_window.sv
rtl/code/pa_code_gen.sv
rtl/code/pa_code.sv
rtl/peak/pa_peak_row.sv
rtl/peak/pa_peak_window.sv
rtl/peak/pa_peak_sort.sv
rtl/peak/pa_result_fifo.sv
rtl/peak/pa_peak.sv
rtl/top/pa_top.sv
rtl/ctrl/pa_job_stage.sv
rtl/ctrl/pa_job_queue.sv
rtl/ctrl/pa_port_regs.sv
rtl/ctrl/pa_ctrl_regs.sv
rtl/ctrl/pa_seq_grid.sv
rtl/ctrl/pa_seq_schedule.sv
rtl/ctrl/pa_seq_preload.sv
rtl/ctrl/pa_seq.sv
rtl/ctrl/pa_ctrl.sv
