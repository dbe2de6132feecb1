// Tracker gate-level testbench, paths from the repository root. The netlist
// and the cell models are added by the make target.
rtl/pkg/pa_pkg.sv
rtl/trk/pkg/pa_trk_pkg.sv
-f rtl/pa_macros_sim.f
+incdir+dv/tb
+incdir+dv/trk/tb
dv/tb/pa_tb_bus_if.sv
dv/trk/tb/pa_trk_tb_pkg.sv
dv/trk/gl/tb_trk_gl.sv
