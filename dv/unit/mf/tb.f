// Unit testbench of the matched filter, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/if/pa_sample_if.sv
rtl/if/pa_window_if.sv
rtl/if/pa_pass_if.sv
rtl/if/pa_dump_if.sv
rtl/macros/fakeregfile_32x46.sv
rtl/ram/pa_ram_1r1w.sv
rtl/mf/pa_mf_fifo.sv
rtl/mf/pa_mf_lane.sv
rtl/mf/pa_mf_datapath.sv
rtl/mf/pa_mf.sv
dv/sva/pa_mf_sva.sv
dv/unit/mf/tb_mf.sv
