# ============================================================================
# tests.mk : top-level tests of the tracker
# ============================================================================

TRK_TESTS := smoke selfcheck regs early_start signal_ca signal_l5 signal_e5a signal_e1 \
             mixed48 stamps commits stop_start start_edges commit_gaps memory_start \
             fetch_burst long_interval fifo_full rate reset saturation acc_saturation \
             random_traffic

TESTS += $(foreach test,$(TRK_TESTS),trk:$(test):1:default)
TESTS += $(foreach test,smoke regs mixed48 stamps commit_gaps fifo_full rate reset \
           random_traffic,trk:$(test):2:default)
TESTS += trk:random_traffic:3:default
TESTS += trk:stop_missed:1:default trk:stop_missed:2:default
TESTS += trk:late_tap_start:1:default trk:late_tap_start:2:default
TESTS += trk:fetch_burst48:1:default trk:fetch_burst48:2:default
TESTS += trk:block_edges:1:default trk:block_edges:2:default
TESTS += trk:long_commit:1:default
TESTS += trk:reset_one_cycle:1:default trk:reset_one_cycle:2:default
TESTS += trk:reset_dump_wait:1:default trk:reset_dump_wait:2:default

# long_interval and acc_saturation simulate 13 and 16 million cycles, which
# take 1,875 s and 2,332 s of CPU in the coverage model, each more than the
# time of a CI run. Coverage leaves them out: long_commit commits N = 32, and
# trk_lane:saturation and the combiner's unit tests reach the clamps of
# saturated sums.
COVERAGE_SKIP += trk:long_interval:1:default trk:acc_saturation:1:default
