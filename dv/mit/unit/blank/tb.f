// Blanker unit testbench, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/mit/pkg/pa_mit_pkg.sv
rtl/mit/if/pa_mit_stream_if.sv
rtl/mit/if/pa_mit_blank_if.sv
rtl/ram/pa_ram_1r1w.sv
-f rtl/pa_macros_sim.f
rtl/mit/blank/pa_mit_blank_detect.sv
rtl/mit/blank/pa_mit_blank.sv
dv/mit/sva/pa_mit_blank_check.sv
+incdir+dv/tb
+incdir+dv/mit/tb
dv/mit/unit/blank/pa_mit_blank_tb_pkg.sv
dv/mit/unit/blank/tb_mit_blank.sv
