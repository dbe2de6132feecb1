# ============================================================================
# pa_trk_record.sby : record FIFO order, loss and head window, by induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pa_trk_pkg.sv pa_trk_rec_if.sv pa_trk_head_if.sv pa_ram_sp.sv pa_trk_record_macro.sv pa_trk_record.sv pa_trk_record_formal.sv --top pa_trk_record_formal
prep -top pa_trk_record_formal

[files]
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/if/pa_trk_rec_if.sv
rtl/trk/if/pa_trk_head_if.sv
rtl/ram/pa_ram_sp.sv
formal/pa_trk_record_macro.sv
rtl/trk/record/pa_trk_record.sv
formal/pa_trk_record_formal.sv
