# ============================================================================
# pa_fft_reader_guard.sby : coherent RAM guard and read order, by induction
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang pa_pkg.sv pa_dump_if.sv pa_fft_reader.sv pa_fft_reader_formal.sv --top pa_fft_reader_formal
prep -top pa_fft_reader_formal

[files]
rtl/pkg/pa_pkg.sv
rtl/if/pa_dump_if.sv
rtl/fft/pa_fft_reader.sv
formal/pa_fft_reader_formal.sv
