# ============================================================================
# lint_waivers_slang.f : slang lint waivers, each with its reason
# ============================================================================

# slang waives unused signals only by category. Verilator -Wall runs the same
# checks signal by signal, with the waivers of rtl/lint_waivers.vlt, so these
# categories stay covered.
-Wno-unused-but-set-variable
-Wno-unused-package-parameter

# The tracker's file list carries the acquisition engine's package for the
# shared APB interface, whose types and functions the tracker does not use.
-Wno-unused-package-typedef
-Wno-unused-package-subroutine
