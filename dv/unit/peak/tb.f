rtl/pkg/pa_pkg.sv
rtl/if/pa_cell_if.sv
rtl/if/pa_result_if.sv
rtl/peak/pa_peak_row.sv
rtl/peak/pa_peak_window.sv
rtl/peak/pa_peak_sort.sv
rtl/peak/pa_result_fifo.sv
rtl/peak/pa_peak.sv
dv/sva/pa_peak_sva.sv
dv/unit/peak/tb_peak.sv
