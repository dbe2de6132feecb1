# ============================================================================
# pa_index_counter.sby : split index counter against a plain counter
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pa_pkg.sv pa_index_counter.sv pa_index_counter_formal.sv --top pa_index_counter_formal
prep -top pa_index_counter_formal

[files]
rtl/pkg/pa_pkg.sv
rtl/frontend/pa_index_counter.sv
formal/pa_index_counter_formal.sv
