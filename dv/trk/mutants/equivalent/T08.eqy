# ============================================================================
# T08.eqy : default of the component state is fully overwritten
# ============================================================================
# Runs from the root of a mutant copy, where original/ holds the file before
# the fault. Every field of the component state is assigned after the
# default, so the default value never reaches an output.

[gold]
read_slang rtl/trk/pkg/pa_trk_pkg.sv rtl/trk/lane/pa_trk_lane_pkg.sv rtl/trk/lane/pa_trk_lane_fetch.sv original/rtl/trk/lane/pa_trk_lane_comp.sv --top pa_trk_lane_comp
prep -top pa_trk_lane_comp

[gate]
read_slang rtl/trk/pkg/pa_trk_pkg.sv rtl/trk/lane/pa_trk_lane_pkg.sv rtl/trk/lane/pa_trk_lane_fetch.sv rtl/trk/lane/pa_trk_lane_comp.sv --top pa_trk_lane_comp
prep -top pa_trk_lane_comp

[strategy sat]
use sat
depth 5
