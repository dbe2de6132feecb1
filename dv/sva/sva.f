// Bound checkers of every unit, paths from the repository root
dv/sva/pa_frontend_sva.sv
dv/sva/pa_index_counter_sva.sv
dv/sva/pa_code_sva.sv
dv/sva/pa_mf_sva.sv
dv/sva/pa_fft_sva.sv
dv/sva/pa_nc_sva.sv
dv/sva/pa_peak_sva.sv
dv/sva/pa_ctrl_regs_sva.sv
dv/sva/pa_seq_sva.sv
dv/sva/pa_top_sva.sv
