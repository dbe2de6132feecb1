# ============================================================================
# coverage.mk : runs that the coverage measurement takes
# ============================================================================

# Every unit testbench is measured on all of its runs. The top-level
# testbenches are measured on the runs below, because a measurement of every
# run of the test lists reached no line, branch or cover point that these
# runs miss (Pasilla code coverage, section 7). Every listed test still runs
# in the simulator with all of its seeds. After a change of the RTL, the
# testbenches or the test lists, make coverage COVERAGE_ALL=1 measures every
# run again, and the list is brought up to date from it.

# ---- Pasilla-ACQ, default build ----
COVERAGE_RUNS := top:abort_burst:1:default \
                 top:blanking:2:default \
                 top:boc_saturation:1:default \
                 top:ca_then_boc:2:default \
                 top:code_wrap:2:default \
                 top:collisions:1:default \
                 top:errors:1:default \
                 top:fft_row_at_last_read:1:default \
                 top:grid_steps:1:default \
                 top:host_backpressure:2:default \
                 top:overrun_short:1:default \
                 top:partials_four:1:default \
                 top:partials_one:1:default \
                 top:partials_sustained:1:default \
                 top:partials_two:1:default \
                 top:partials_two_half:1:default \
                 top:presum_ca:1:default \
                 top:reset_held_access:1:default \
                 top:sideband:2:default \
                 top:smoke_regs:2:default \
                 top:sparse_peaks:1:default \
                 top:strong_signal:2:default

# ---- Pasilla-ACQ, minimal build ----
COVERAGE_RUNS += top:back_to_back_jobs:3:minimal \
                 top:ca_then_boc:3:minimal \
                 top:code_wrap:3:minimal \
                 top:collisions:3:minimal \
                 top:doppler_edges:3:minimal \
                 top:errors:3:minimal \
                 top:smoke_regs:3:minimal

# ---- Pasilla-TRK ----
COVERAGE_RUNS += trk:commit_gaps:1:default \
                 trk:fetch_burst:1:default \
                 trk:fifo_full:2:default \
                 trk:late_tap_start:2:default \
                 trk:long_commit:1:default \
                 trk:random_traffic:3:default \
                 trk:regs:2:default \
                 trk:reset:1:default \
                 trk:saturation:1:default \
                 trk:signal_l5:1:default \
                 trk:stamps:1:default \
                 trk:start_edges:1:default
