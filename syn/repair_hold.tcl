# ============================================================================
# repair_hold.tcl : hold repair with a larger buffer limit after CTS
# ============================================================================

# The flow's own repair stops at 20 % more buffers. The enable loops of the
# flops and the ports that go straight to a flop need more than that in some
# units, so hold is repaired again with the limit of HOLD_BUFFER_PERCENT and
# the new cells are legalized.
repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
  -verbose

detailed_placement
check_placement -verbose
