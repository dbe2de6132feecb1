# ============================================================================
# tests.mk : unit tests of the combiner
# ============================================================================

# The combiner's registers start from random values.
TB_DUT_trk_comb := pa_trk_comb

TESTS += trk_comb:random:1:default
TESTS += trk_comb:random:2:default
TESTS += trk_comb:rotation:3:default
TESTS += trk_comb:shift:4:default
TESTS += trk_comb:combine:5:default
TESTS += trk_comb:components:6:default
TESTS += trk_comb:negative:7:default
TESTS += trk_comb:burst:8:default
TESTS += trk_comb:stream:9:default
TESTS += trk_comb:stream:10:default
