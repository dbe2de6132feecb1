// Pasilla-MIT driving Pasilla-TRK, paths from the repository root
-f rtl/pa_mit.f
-f rtl/pa_trk.f
-f rtl/pa_macros_sim.f
-f dv/mit/sva/sva.f
-f dv/trk/sva/sva.f
+incdir+dv/tb
+incdir+dv/mit/tb
+incdir+dv/trk/tb
dv/tb/pa_tb_bus_if.sv
dv/mit/tb/pa_mit_tb_spec_pkg.sv
dv/mit/tb/pa_mit_tb_if.sv
dv/mit/tb/pa_mit_tb_pkg.sv
dv/trk/tb/pa_trk_tb_pkg.sv
dv/mit/system/pa_mit_system_pkg.sv
dv/mit/system/tb_mit_system.sv
