# ============================================================================
# tests.mk : unit tests of the matched filter
# ============================================================================

# The filter's registers and memories start from random values.
TB_DUT_mf := pa_mf

TESTS += mf:random:1:default
TESTS += mf:random:2:default
TESTS += mf:burst:1:default
TESTS += mf:burst:2:default
TESTS += mf:strong:1:default
TESTS += mf:fast:1:default
TESTS += mf:fast:2:default
TESTS += mf:late_saturation:1:default
TESTS += mf:round_edge:1:default
TESTS += mf:reset:1:default
TESTS += mf:reset:2:default
