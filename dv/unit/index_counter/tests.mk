# ============================================================================
# tests.mk : unit tests of the split index counter
# ============================================================================

# The counters' registers start from random values.
TB_DUT_index_counter := pa_index_counter

TESTS += index_counter:random:1:default
TESTS += index_counter:random:2:default
