# ============================================================================
# tests.mk : unit tests of the sweep sequencer
# ============================================================================

# The sequencer's registers start from random values.
TB_DUT_seq := pa_seq

TESTS += seq:basic:1:default
TESTS += seq:basic:2:default
TESTS += seq:random:1:default
TESTS += seq:random:2:default
TESTS += seq:random:3:default
TESTS += seq:stress:1:default
TESTS += seq:stress:2:default
TESTS += seq:stress:3:default
TESTS += seq:abort_build:1:default
TESTS += seq:abort_build:2:default
