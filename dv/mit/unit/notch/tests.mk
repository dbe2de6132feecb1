# ============================================================================
# tests.mk : unit tests of the notch stage
# ============================================================================

# The stage's registers start from random values.
TB_DUT_mit_notch := pa_mit_notch

TESTS += mit_notch:lock:1:default
TESTS += mit_notch:bound:2:default
TESTS += mit_notch:bound_clamp:10:default
TESTS += mit_notch:blanking:3:default
TESTS += mit_notch:pole:4:default
TESTS += mit_notch:delay:5:default
TESTS += mit_notch:modes:6:default
TESTS += mit_notch:tones:7:default
TESTS += mit_notch:random:8:default
TESTS += mit_notch:random:9:default
TESTS += mit_notch:inflight:11:default
TESTS += mit_notch:quiet:12:default
