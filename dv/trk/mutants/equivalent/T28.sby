# ============================================================================
# T28.sby : absent group index is never requested
# ============================================================================
# Runs from this folder in a mutant copy, where original/ holds the file
# before the fault. Group index 3 is reached only through a channel of 48 or
# more, which the decode refuses for a configuration access and which is
# never free for a START, so cfg_req_q is low whenever cfg_group_q is 3. Every
# use of the absent acknowledge is gated by cfg_req_q.
#
# Both copies start from the same all-zero state and then see the same free
# inputs, reset included. No assumption is made on the group memories.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang pa_pkg.sv pa_trk_pkg.sv pa_apb_if.sv pa_trk_sched_if.sv pa_trk_cfg_if.sv pa_trk_hostcode_if.sv pa_trk_head_if.sv pa_trk_family_if.sv pa_trk_ctrl_check.sv pa_trk_ctrl_channels.sv pa_trk_ctrl_family.sv pa_trk_ctrl_irq.sv gold.sv pa_trk_ctrl_flat.sv --top pa_trk_ctrl_flat
prep -top pa_trk_ctrl_flat
flatten
rename pa_trk_ctrl_flat gold
design -stash gold
read_slang pa_pkg.sv pa_trk_pkg.sv pa_apb_if.sv pa_trk_sched_if.sv pa_trk_cfg_if.sv pa_trk_hostcode_if.sv pa_trk_head_if.sv pa_trk_family_if.sv pa_trk_ctrl_check.sv pa_trk_ctrl_channels.sv pa_trk_ctrl_family.sv pa_trk_ctrl_irq.sv gate.sv pa_trk_ctrl_flat.sv --top pa_trk_ctrl_flat
prep -top pa_trk_ctrl_flat
flatten
rename pa_trk_ctrl_flat gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
setundef -zero -init
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[files]
pa_pkg.sv ../../../../rtl/pkg/pa_pkg.sv
pa_trk_pkg.sv ../../../../rtl/trk/pkg/pa_trk_pkg.sv
pa_apb_if.sv ../../../../rtl/if/pa_apb_if.sv
pa_trk_sched_if.sv ../../../../rtl/trk/if/pa_trk_sched_if.sv
pa_trk_cfg_if.sv ../../../../rtl/trk/if/pa_trk_cfg_if.sv
pa_trk_hostcode_if.sv ../../../../rtl/trk/if/pa_trk_hostcode_if.sv
pa_trk_head_if.sv ../../../../rtl/trk/if/pa_trk_head_if.sv
pa_trk_family_if.sv ../../../../rtl/trk/if/pa_trk_family_if.sv
pa_trk_ctrl_check.sv ../../../../rtl/trk/ctrl/pa_trk_ctrl_check.sv
pa_trk_ctrl_channels.sv ../../../../rtl/trk/ctrl/pa_trk_ctrl_channels.sv
pa_trk_ctrl_family.sv ../../../../rtl/trk/ctrl/pa_trk_ctrl_family.sv
pa_trk_ctrl_irq.sv ../../../../rtl/trk/ctrl/pa_trk_ctrl_irq.sv
pa_trk_ctrl_flat.sv pa_trk_ctrl_flat.sv
gold.sv ../../../../original/rtl/trk/ctrl/pa_trk_ctrl.sv
gate.sv ../../../../rtl/trk/ctrl/pa_trk_ctrl.sv
