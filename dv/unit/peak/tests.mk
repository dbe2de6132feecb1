# ============================================================================
# tests.mk : unit tests of the peak search and result FIFO
# ============================================================================

# The peak unit's registers start from random values.
TB_DUT_peak := pa_peak

TESTS += peak:random:1:default
TESTS += peak:random:2:default
TESTS += peak:ties:3:default
TESTS += peak:abort:4:default
TESTS += peak:overrun:5:default
TESTS += peak:overrun:6:default
