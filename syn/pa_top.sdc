# ============================================================================
# pa_top.sdc : clock and port timing of pa_top and its units
# ============================================================================

# ---- Clock ----
# Times are in ps, the unit of the ASAP7 cell libraries.
set clock_period 2444.0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50.0 [get_clocks clk]

# ---- Port delays ----
# Inputs come from flops of the surrounding chip, or of the neighbouring units
# when a unit is laid out alone, and outputs go to flops there, so each side
# gets 30 % of the period at most and none at least. The same rules fit every
# block whose clock and reset are named clk and rst_n.
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]

set input_max  [expr {0.30 * $clock_period}]
set input_min  0.0
set output_max [expr {0.30 * $clock_period}]
set output_min 0.0

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# ---- Reset ----
# The synchronous reset fans out to every control register through a buffer
# tree, so it arrives early from its synchronizer and leaves the tree most of
# the period.
set_input_delay  -clock clk -max [expr {0.10 * $clock_period}] [get_ports rst_n]
set_input_delay  -clock clk -min 0.0                           [get_ports rst_n]

# ---- Drive and load ----
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
