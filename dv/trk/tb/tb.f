// Tracker top-level testbench, paths from the repository root
-f rtl/pa_trk.f
-f rtl/pa_macros_sim.f
-f dv/trk/sva/sva.f
+incdir+dv/tb
+incdir+dv/trk/tb
dv/tb/pa_tb_bus_if.sv
dv/trk/tb/pa_trk_tb_pkg.sv
dv/trk/tb/tb_trk.sv
