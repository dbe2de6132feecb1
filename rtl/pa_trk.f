// Synthesizable sources of pa_trk, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/trk/pkg/pa_trk_pkg.sv
rtl/trk/lane/pa_trk_lane_pkg.sv
rtl/if/pa_apb_if.sv
rtl/trk/if/pa_trk_sched_if.sv
rtl/trk/if/pa_trk_chan_if.sv
rtl/trk/if/pa_trk_fetch_if.sv
rtl/trk/if/pa_trk_hostcode_if.sv
rtl/trk/if/pa_trk_dump_if.sv
rtl/trk/if/pa_trk_rec_if.sv
rtl/trk/if/pa_trk_head_if.sv
rtl/trk/if/pa_trk_cfg_if.sv
rtl/trk/if/pa_trk_family_if.sv
rtl/ram/pa_ram_sp.sv
rtl/ram/pa_ram_1r1w.sv

// Sample input and schedule
rtl/trk/input/pa_trk_input.sv

// Channel memories
rtl/trk/chanmem/pa_trk_chanmem.sv

// Lanes
rtl/trk/lane/pa_trk_lane_nco.sv
rtl/trk/lane/pa_trk_lane_comp.sv
rtl/trk/lane/pa_trk_lane_fetch.sv
rtl/trk/lane/pa_trk_lane_taps.sv
rtl/trk/lane/pa_trk_lane_acc.sv
rtl/trk/lane/pa_trk_lane_dump.sv
rtl/trk/lane/pa_trk_lane_ctrl.sv
rtl/trk/lane/pa_trk_lane.sv

// Code RAM
rtl/trk/code/pa_trk_code_arbiter.sv
rtl/trk/code/pa_trk_code.sv

// Combiner and record FIFO
rtl/trk/comb/pa_trk_comb_scale.sv
rtl/trk/comb/pa_trk_comb.sv
rtl/trk/record/pa_trk_record.sv

// Control
rtl/trk/ctrl/pa_trk_ctrl_check.sv
rtl/trk/ctrl/pa_trk_ctrl_channels.sv
rtl/trk/ctrl/pa_trk_ctrl_family.sv
rtl/trk/ctrl/pa_trk_ctrl_irq.sv
rtl/trk/ctrl/pa_trk_ctrl.sv

// Top level
rtl/trk/top/pa_trk.sv
