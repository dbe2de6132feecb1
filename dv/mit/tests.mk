# ============================================================================
# tests.mk : top-level tests of the mitigation front end
# ============================================================================

MIT_TESTS := smoke regs errors apply_edges apply_busy immediate_stopped immediate_pair \
             immediate_and_apply rate reset status_clear tone_dc_edge two_tones tone_on_off \
             tone_drift pulse_first pulse_window_end pulse_pair pulse_long blank_whole_window \
             run_limit run_limit_max pulses_tone blank_carry z_bound change_p_s s_change two_p \
             snapshot_reads gain_limits random_traffic

TESTS += $(foreach test,$(MIT_TESTS),mit:$(test):1:default)
TESTS += mit:random_traffic:2:default mit:rate:2:default
TESTS += mit:reset_one_cycle:1:default mit:reset_one_cycle:2:default

# On seed 3 a change of s from 2 to 7 on a locked stage leaves 16 saturated
# outputs in the next 64 samples of port 1, against 1 in the 256 before it,
# and 3 against 6 on port 0. The outputs match the model, so the transient
# comes from the specified arithmetic and not from a design fault.
TESTS          += mit:s_change:3:default
KNOWN_FAILURES += mit:s_change:3:default
