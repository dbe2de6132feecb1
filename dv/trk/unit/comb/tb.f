// Combiner unit testbench, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/if/pa_trk_dump_if.sv
rtl/trk/if/pa_trk_rec_if.sv
rtl/ram/pa_ram_sp.sv
rtl/ram/pa_ram_1r1w.sv
-f rtl/pa_macros_sim.f
rtl/trk/comb/pa_trk_comb_scale.sv
rtl/trk/comb/pa_trk_comb.sv
dv/trk/sva/pa_trk_comb_sva.sv
dv/trk/unit/comb/tb_trk_comb.sv
