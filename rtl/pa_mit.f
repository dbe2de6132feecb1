// Synthesizable sources of pa_mit, paths from the repository root
rtl/pkg/pa_pkg.sv
rtl/mit/pkg/pa_mit_pkg.sv
rtl/if/pa_apb_if.sv
rtl/mit/if/pa_mit_stream_if.sv
rtl/mit/if/pa_mit_blank_if.sv
rtl/mit/if/pa_mit_notch_if.sv
rtl/mit/if/pa_mit_requant_if.sv
rtl/ram/pa_ram_1r1w.sv

// Pulse blanker
rtl/mit/blank/pa_mit_blank_detect.sv
rtl/mit/blank/pa_mit_blank.sv

// Notch stages
rtl/mit/notch/pa_mit_notch_mult.sv
rtl/mit/notch/pa_mit_notch_step.sv
rtl/mit/notch/pa_mit_notch_bound.sv
rtl/mit/notch/pa_mit_notch_removed.sv
rtl/mit/notch/pa_mit_notch.sv

// Requantizer
rtl/mit/requant/pa_mit_gain_table.sv
rtl/mit/requant/pa_mit_requant_loop.sv
rtl/mit/requant/pa_mit_requant.sv

// Control
rtl/mit/ctrl/pa_mit_ctrl_pkg.sv
rtl/mit/ctrl/pa_mit_ctrl_input.sv
rtl/mit/ctrl/pa_mit_ctrl_window.sv
rtl/mit/ctrl/pa_mit_ctrl_port.sv
rtl/mit/ctrl/pa_mit_ctrl_irq.sv
rtl/mit/ctrl/pa_mit_ctrl.sv

// Top level
rtl/mit/top/pa_mit.sv
