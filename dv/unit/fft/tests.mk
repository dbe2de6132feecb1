# ============================================================================
# tests.mk : unit tests of the FFT and non-coherent accumulation
# ============================================================================

TESTS += fft:basic:1:default
TESTS += fft:abort:2:default
TESTS += fft:overrun:3:default
TESTS += fft:reset:4:default
TESTS += fft:random:5:default
TESTS += fft:random:6:default
TESTS += fft:short:7:default
TESTS += fft:short:8:default
TESTS += fft:full:9:default
