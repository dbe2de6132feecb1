// Unit test of pa_index_counter, paths from the repository root
rtl/frontend/pa_index_counter.sv
dv/sva/pa_index_counter_sva.sv
dv/unit/index_counter/tb_index_counter.sv
