# ============================================================================
# pa_trk_stamp_wrap.sby : stamps applied across the wraps and at the window edges
# ============================================================================

[options]
mode cover
depth 8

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
