# ============================================================================
# pa_trk_stamp.sby : due test and START window of a lane, by induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pa_trk_pkg.sv pa_trk_lane_pkg.sv pa_trk_lane_ctrl.sv pa_trk_stamp_formal.sv --top pa_trk_stamp_formal
prep -top pa_trk_stamp_formal

[files]
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/lane/pa_trk_lane_pkg.sv
rtl/trk/lane/pa_trk_lane_ctrl.sv
formal/pa_trk_stamp_formal.sv
