# ============================================================================
# pa_result_fifo.sby : result FIFO order and no loss
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pa_pkg.sv pa_result_fifo.sv pa_result_fifo_formal.sv --top pa_result_fifo_formal
prep -top pa_result_fifo_formal

[files]
rtl/pkg/pa_pkg.sv
rtl/peak/pa_result_fifo.sv
formal/pa_result_fifo_formal.sv
