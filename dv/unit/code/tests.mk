# ============================================================================
# tests.mk : unit tests of the replica buffers and windows
# ============================================================================

# The code unit's registers start from random values, and the minimal build
# runs without the direct-BOC replica.
TB_DUT_code        := pa_code
TB_PARAMETERS_code := BOC_DIRECT_EN

TESTS += code:random:1:default
TESTS += code:random:2:default
TESTS += code:random:3:minimal
TESTS += code:wrap:4:default
TESTS += code:wrap:5:minimal
