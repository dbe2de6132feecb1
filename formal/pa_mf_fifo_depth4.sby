# ============================================================================
# pa_mf_fifo_depth4.sby : sample FIFO order at the filter's depth
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pa_mf_fifo.sv pa_mf_fifo_formal.sv --top pa_mf_fifo_formal -G DEPTH=4 -G WIDTH=16
prep -top pa_mf_fifo_formal

[files]
rtl/mf/pa_mf_fifo.sv
formal/pa_mf_fifo_formal.sv
