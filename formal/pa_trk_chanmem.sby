# ============================================================================
# pa_trk_chanmem.sby : state write-back and whole commit rows, by induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pa_trk_pkg.sv pa_trk_sched_if.sv pa_trk_chan_if.sv pa_trk_cfg_if.sv pa_ram_1r1w.sv fakeregfile_32x46.sv pa_trk_chanmem.sv pa_trk_chanmem_formal.sv --top pa_trk_chanmem_formal
prep -top pa_trk_chanmem_formal

[files]
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/if/pa_trk_sched_if.sv
rtl/trk/if/pa_trk_chan_if.sv
rtl/trk/if/pa_trk_cfg_if.sv
rtl/ram/pa_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/trk/chanmem/pa_trk_chanmem.sv
formal/pa_trk_chanmem_formal.sv
