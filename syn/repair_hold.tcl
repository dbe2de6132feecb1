# ============================================================================
# repair_hold.tcl : hold repair with a larger buffer limit after CTS
# ============================================================================

# The flow's own repair stops at 20 % more buffers. The delay lines of pa_fft
# and the flop-to-flop paths at the unit ports need more than that to meet
# the 50 ps hold uncertainty, so hold is repaired again with the limit of
# HOLD_BUFFER_PERCENT and the new cells are legalized.
repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
  -verbose

detailed_placement
check_placement -verbose
