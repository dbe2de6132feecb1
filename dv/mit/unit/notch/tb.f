// Notch stage unit testbench, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/mit/pkg/pa_mit_pkg.sv
rtl/mit/if/pa_mit_stream_if.sv
rtl/mit/if/pa_mit_notch_if.sv
rtl/mit/notch/pa_mit_notch_mult.sv
rtl/mit/notch/pa_mit_notch_step.sv
rtl/mit/notch/pa_mit_notch_bound.sv
rtl/mit/notch/pa_mit_notch_removed.sv
rtl/mit/notch/pa_mit_notch.sv
dv/mit/sva/pa_mit_notch_check.sv
+incdir+dv/tb
+incdir+dv/mit/tb
dv/mit/unit/notch/pa_mit_notch_tb_pkg.sv
dv/mit/unit/notch/tb_mit_notch.sv
