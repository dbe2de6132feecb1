# ============================================================================
# tests.mk : system test of the front end driving the tracker
# ============================================================================

TESTS += mit_system:tone:1:default

# Coverage leaves the system test out. Its model holds pa_mit and pa_trk
# under other hierarchy names than their own testbenches, so lcov counted
# most of their branches a second time. That lowered the tracker's branch
# figure from 100.0 % to 96.4 % and the front end's from 97.6 % to 90.3 %,
# and it reached no line that the blocks' own runs miss.
COVERAGE_SKIP += mit_system:tone:1:default
