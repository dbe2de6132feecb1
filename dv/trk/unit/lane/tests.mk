# ============================================================================
# tests.mk : unit tests of the tracking lane
# ============================================================================

# The lane's registers start from random values.
TB_DUT_trk_lane := pa_trk_lane

TESTS += trk_lane:gps_ca:1:default
TESTS += trk_lane:gps_ca:2:default
TESTS += trk_lane:l5:3:default
TESTS += trk_lane:memory:4:default
TESTS += trk_lane:memory:5:default
TESTS += trk_lane:secondary:6:default
TESTS += trk_lane:boc:7:default
TESTS += trk_lane:spacing:8:default
TESTS += trk_lane:start:9:default
TESTS += trk_lane:start:10:default
TESTS += trk_lane:stop:11:default
TESTS += trk_lane:commit:12:default
TESTS += trk_lane:commit:13:default
TESTS += trk_lane:mixed:14:default
TESTS += trk_lane:mixed:15:default
TESTS += trk_lane:random:16:default
TESTS += trk_lane:random:17:default
TESTS += trk_lane:random:18:default
TESTS += trk_lane:saturation:19:default
TESTS += trk_lane:wraps:20:default
TESTS += trk_lane:wraps:22:default
