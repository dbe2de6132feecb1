# ============================================================================
# M21.eqy : moved peak of slot 0 is never selected
# ============================================================================
# Runs from the root of a mutant copy, where original/ holds the file before
# the fault. Slot 0 never takes a moved peak, because below[0] is constant
# zero, so moved[0] has no load.

[gold]
read_slang rtl/pkg/pa_pkg.sv original/rtl/peak/pa_peak_sort.sv --top pa_peak_sort
prep -top pa_peak_sort

[gate]
read_slang rtl/pkg/pa_pkg.sv rtl/peak/pa_peak_sort.sv --top pa_peak_sort
prep -top pa_peak_sort

# The two values of moved[0] differ by design, so the bus is no cut point.
[match pa_peak_sort]
gold-nomatch moved*
gate-nomatch moved*

[strategy sat]
use sat
depth 5
