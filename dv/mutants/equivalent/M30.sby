# ============================================================================
# M30.sby : reset value of next_snapped_r is never observed
# ============================================================================
# Runs from this folder in a mutant copy, where original/ holds the file
# before the fault. The sequencer leaves RUN_IDLE only through start, which
# clears next_snapped_r, so its reset value cannot reach an output.
#
# Both copies start from the same all-zero state and then see the same free
# inputs, reset included, so the fault is exercised by every reset. The
# property needs no reset assumption. Induction alone would fail on states
# that no reset reaches, hence the PDR engine.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang pa_pkg.sv gold.sv --top pa_seq_schedule
prep -top pa_seq_schedule
flatten
rename pa_seq_schedule gold
design -stash gold
read_slang pa_pkg.sv gate.sv --top pa_seq_schedule
prep -top pa_seq_schedule
flatten
rename pa_seq_schedule gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
pa_pkg.sv ../../../rtl/pkg/pa_pkg.sv
gold.sv ../../../original/rtl/ctrl/pa_seq_schedule.sv
gate.sv ../../../rtl/ctrl/pa_seq_schedule.sv
