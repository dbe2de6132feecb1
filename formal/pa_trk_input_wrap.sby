# ============================================================================
# pa_trk_input_wrap.sby : the proof reaches the wrap of the sample counter
# ============================================================================

[options]
mode cover
depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang pa_trk_pkg.sv pa_trk_sched_if.sv pa_ram_1r1w.sv fakeregfile_32x46.sv pa_trk_input.sv pa_trk_input_formal.sv --top pa_trk_input_formal
prep -top pa_trk_input_formal

[files]
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/if/pa_trk_sched_if.sv
rtl/ram/pa_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/trk/input/pa_trk_input.sv
formal/pa_trk_input_formal.sv
