// Unit test of pa_frontend, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/if/pa_sched_if.sv
rtl/if/pa_fecfg_if.sv
rtl/if/pa_sample_if.sv
rtl/frontend/pa_blanker.sv
rtl/frontend/pa_carrier_nco.sv
rtl/frontend/pa_resampler.sv
rtl/frontend/pa_wipeoff.sv
rtl/frontend/pa_presum.sv
rtl/frontend/pa_fir.sv
rtl/frontend/pa_index_counter.sv
rtl/frontend/pa_frontend.sv
dv/sva/pa_frontend_sva.sv
dv/sva/pa_index_counter_sva.sv
dv/unit/frontend/tb_frontend.sv
