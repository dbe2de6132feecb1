rtl/pkg/pa_pkg.sv
rtl/if/pa_codewr_if.sv
rtl/if/pa_preload_if.sv
rtl/if/pa_window_if.sv
rtl/macros/fakeram7_256x32.sv
rtl/ram/pa_ram_sp.sv
rtl/code/pa_code_window.sv
rtl/code/pa_code_gen.sv
rtl/code/pa_code.sv
dv/sva/pa_code_sva.sv
dv/unit/code/tb_code.sv
