// Lane unit testbench, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/lane/pa_trk_lane_pkg.sv
rtl/trk/if/pa_trk_sched_if.sv
rtl/trk/if/pa_trk_chan_if.sv
rtl/trk/if/pa_trk_fetch_if.sv
rtl/trk/if/pa_trk_dump_if.sv
rtl/trk/if/pa_trk_family_if.sv
rtl/ram/pa_ram_sp.sv
rtl/ram/pa_ram_1r1w.sv
-f rtl/pa_macros_sim.f
rtl/trk/lane/pa_trk_lane_nco.sv
rtl/trk/lane/pa_trk_lane_comp.sv
rtl/trk/lane/pa_trk_lane_fetch.sv
rtl/trk/lane/pa_trk_lane_taps.sv
rtl/trk/lane/pa_trk_lane_acc.sv
rtl/trk/lane/pa_trk_lane_dump.sv
rtl/trk/lane/pa_trk_lane_ctrl.sv
rtl/trk/lane/pa_trk_lane.sv
dv/trk/sva/pa_trk_lane_sva.sv
dv/trk/unit/lane/trk_lane_model_pkg.sv
dv/trk/unit/lane/tb_trk_lane.sv
