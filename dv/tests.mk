# ============================================================================
# tests.mk : top-level tests of both builds
# ============================================================================

TOP_TESTS := model_selfcheck smoke_regs bpsk10_single back_to_back_jobs errors \
             host_backpressure abort_queued reset_mid_pass code_wrap \
             doppler_edges tiered_code boc_direct blanking second_port \
             strong_signal abort_burst first_pass_held sideband ca_then_boc \
             boc_saturation presum_ca grid_steps sparse_peaks collisions \
             overrun_short reset_each_build tiered_e1 boc_side_peaks \
             reset_held_access partials_one partials_two partials_two_half \
             partials_four partials_sustained fft_row_at_last_read

TESTS += $(foreach test,$(TOP_TESTS),top:$(test):1:default)
TESTS += $(foreach test,$(TOP_TESTS),top:$(test):2:default)
TESTS += $(foreach test,$(TOP_TESTS),top:$(test):3:minimal)
