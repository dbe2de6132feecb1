// Gate-level testbench, paths from the repository root. The netlist and
// the cell models are added by the make target.
rtl/pkg/pa_pkg.sv
-f rtl/pa_macros_sim.f
+incdir+dv/tb
dv/tb/pa_tb_bus_if.sv
dv/tb/pa_tb_pkg.sv
dv/gl/tb_gl.sv
