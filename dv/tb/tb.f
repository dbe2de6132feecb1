// Top-level testbench, paths from the repository root
-f rtl/pa_rtl.f
-f rtl/pa_macros_sim.f
-f dv/sva/sva.f
+incdir+dv/tb
dv/tb/pa_tb_bus_if.sv
dv/tb/pa_tb_pkg.sv
dv/tb/pa_tb_fft_probe.sv
dv/tb/tb_top.sv
