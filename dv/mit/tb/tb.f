// Mitigation front end top-level testbench, paths from the repository root
-f rtl/pa_mit.f
-f rtl/pa_macros_sim.f
-f dv/mit/sva/sva.f
+incdir+dv/tb
+incdir+dv/mit/tb
dv/tb/pa_tb_bus_if.sv
dv/mit/tb/pa_mit_tb_spec_pkg.sv
dv/mit/tb/pa_mit_tb_if.sv
dv/mit/tb/pa_mit_tb_pkg.sv
dv/mit/tb/tb_mit.sv
