# ============================================================================
# tests.mk : system test of the front end driving the tracker
# ============================================================================

TESTS += mit_system:tone:1:default
