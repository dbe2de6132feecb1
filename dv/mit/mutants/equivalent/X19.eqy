# ============================================================================
# X19.eqy : exponent floor taken with or without equality
# ============================================================================
# Runs from the root of a mutant copy, where original/ holds the file before
# the fault. When the leading one equals the floor, both forms of the
# compare load the same value into the exponent.

[gold]
read_slang rtl/mit/pkg/pa_mit_pkg.sv original/rtl/mit/notch/pa_mit_notch_step.sv --top pa_mit_notch_step
prep -top pa_mit_notch_step

[gate]
read_slang rtl/mit/pkg/pa_mit_pkg.sv rtl/mit/notch/pa_mit_notch_step.sv --top pa_mit_notch_step
prep -top pa_mit_notch_step

[strategy sat]
use sat
depth 5
