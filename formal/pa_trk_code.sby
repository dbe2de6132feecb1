# ============================================================================
# pa_trk_code.sby : code RAM grants and service bounds, by induction
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang pa_pkg.sv pa_trk_pkg.sv pa_trk_fetch_if.sv pa_trk_hostcode_if.sv pa_ram_sp.sv fakeram7_256x32.sv pa_trk_code_arbiter.sv pa_trk_code.sv pa_trk_code_formal.sv --top pa_trk_code_formal
prep -top pa_trk_code_formal

[files]
rtl/pkg/pa_pkg.sv
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/if/pa_trk_fetch_if.sv
rtl/trk/if/pa_trk_hostcode_if.sv
rtl/ram/pa_ram_sp.sv
rtl/macros/fakeram7_256x32.sv
rtl/trk/code/pa_trk_code_arbiter.sv
rtl/trk/code/pa_trk_code.sv
formal/pa_trk_code_formal.sv
