# ============================================================================
# tests.mk : unit tests of the pulse blanker
# ============================================================================

# The blanker's registers start from random values.
TB_DUT_mit_blank := pa_mit_blank

TESTS += mit_blank:zero:1:default
TESTS += mit_blank:maxima:2:default
TESTS += mit_blank:run_limit:3:default
TESTS += mit_blank:escape:8:default
TESTS += mit_blank:fixed:4:default
TESTS += mit_blank:adaptive:5:default
TESTS += mit_blank:random:6:default
TESTS += mit_blank:random:7:default
