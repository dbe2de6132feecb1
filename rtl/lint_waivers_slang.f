# ============================================================================
# lint_waivers_slang.f : slang lint waivers, each with its reason
# ============================================================================

# slang waives unused signals only by category. Verilator -Wall runs the same
# checks signal by signal, with the waivers of rtl/lint_waivers.vlt, so these
# categories stay covered.
-Wno-unused-but-set-variable
-Wno-unused-package-parameter
