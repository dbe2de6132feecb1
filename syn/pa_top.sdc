# ============================================================================
# pa_top.sdc : clock and port timing of the blocks and their units
# ============================================================================

# ---- Clock ----
# Times are in ps, the unit of the ASAP7 cell libraries.
set clock_period      2444.0
set setup_uncertainty 50.0

# Hold takes its own uncertainty for the skew that the assembled block's tree
# can add between the two ends of a path, which is the spread of the units'
# insertion delays from one layout to the next at the fast corner (20 ps).
# The hold lost between estimated and extracted parasitics is covered by the
# repair margin in config.mk and not by this figure. A port path takes no
# hold uncertainty, because the latency range of clk_ports already places
# the far flop at either end of the spread.
set hold_uncertainty      20.0
set port_hold_uncertainty  0.0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ---- Flops beyond the ports ----
# The flops on the far side of every port hang on the same balanced clock
# tree as the unit's own, so port delays count from the virtual clock
# clk_ports, which carries the insertion delay of the unit's own tree. Its
# latency is a source latency, because the flow propagates every clock once
# the tree is built and then drops network latencies. Until then clk carries
# the figure of the corner as network latency.
#
# The tree is about twice as slow at the slow corner, and a latency cannot
# differ by corner within one set of constraints. The variable timing_corner
# therefore names the corner whose figures apply (WC or BC), and the router
# and the sign-off read this file once for each corner into a timing mode of
# its own. A tool that reads it once, with timing_corner unset, gets the slow
# corner's figures, because each such reader (synthesis and the layout steps
# before the clock tree) times setup at the slow corner alone.
#
# The following figures are the insertion delays of the flops in the unit
# layouts at the fast and slow corner (ps). The median of a unit moved from
# one layout to the next by up to 20 ps either way of these figures at the
# fast corner and 35 ps at the slow one, so the virtual clock takes each
# figure as a range of 20 ps either way at the fast corner and 40 ps at the
# slow one, with every check on the pessimistic side of the range. Each
# block keeps figures deeper than those of any of its units, pa_top those
# that pa_fft once had and pa_trk those that pa_trk_chanmem once had.
#
# pa_mit has not been laid out, so its figures are an estimate. In the units
# laid out without large macros (pa_trk_ctrl, pa_frontend, pa_trk_lane,
# pa_peak and pa_ctrl, 1,100 to 4,300 registers in synthesis) the figures
# grow by about 10 ps at the fast corner and 18 ps at the slow one for each
# doubling of the register count. pa_mit synthesizes to about 12,300
# registers, 1.5 doublings above pa_ctrl, so it takes the figures of pa_ctrl
# plus 15 ps and 30 ps.
set insertion_delays {
  pa_frontend_unit     { 70 135}
  pa_code_unit         { 80 155}
  pa_mf_unit           {125 240}
  pa_fft_unit          {120 215}
  pa_nc_unit           { 90 165}
  pa_peak_unit         { 80 155}
  pa_ctrl_unit         { 85 165}
  pa_top               {140 255}
  pa_trk_input_unit    { 85 180}
  pa_trk_lane_unit     { 75 155}
  pa_trk_chanmem_unit  {125 245}
  pa_trk_code_unit     {105 210}
  pa_trk_comb_unit     { 60 110}
  pa_trk_record_unit   { 55 100}
  pa_trk_ctrl_unit     { 65 130}
  pa_trk               {135 265}
  pa_mit               {100 195}
}
set fast_spread 20.0
set slow_spread 40.0

# The name is an object in synthesis and a string in the router.
set design [current_design]
catch {set design [get_name $design]}
set insertion_fast [lindex [dict get $insertion_delays $design] 0]
set insertion_slow [lindex [dict get $insertion_delays $design] 1]

if {![info exists timing_corner]} {
  set timing_corner WC
}
switch -- $timing_corner {
  WC {
    set network_latency $insertion_slow
    set latency_early   [expr {$insertion_slow - $slow_spread}]
    set latency_late    [expr {$insertion_slow + $slow_spread}]
  }
  BC {
    set network_latency $insertion_fast
    set latency_early   [expr {$insertion_fast - $fast_spread}]
    set latency_late    [expr {$insertion_fast + $fast_spread}]
  }
  default {
    error "pa_top.sdc: timing_corner must be WC, BC or unset, not $timing_corner"
  }
}

set_clock_latency $network_latency [get_clocks clk]

create_clock -name clk_ports -period $clock_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_ports]
set_clock_uncertainty -hold  $port_hold_uncertainty [get_clocks clk_ports]
set_clock_uncertainty -hold  $port_hold_uncertainty -from [get_clocks clk_ports] -to [get_clocks clk]
set_clock_uncertainty -hold  $port_hold_uncertainty -from [get_clocks clk] -to [get_clocks clk_ports]
set_clock_latency -source -early $latency_early [get_clocks clk_ports]
set_clock_latency -source -late  $latency_late  [get_clocks clk_ports]

# ---- Boundary budgets ----
# Every unit port is one side of a boundary between two units, and both
# sides take their delays from one allowance, the time from the driving
# flop's clock pin to the port. The receiver's input delay is that allowance,
# and the driver's output delay is the period less the setup uncertainty less
# the allowance, so the two sides of a boundary add up to one period less the
# setup uncertainty. For hold, the receiver takes the far flop's clock at
# the early end of the range and its minimum input delay just below the
# clock-to-output time of the library's flops at the fast corner. The driver
# must deliver that time after the late end of the range, so its minimum
# output delay is the port hold uncertainty less that figure. The two sides
# together cover the whole range between the two flops, 40 ps at the fast
# corner and 80 ps at the slow one.
set flop_output_min 25.0

# Setup launches inputs at the late latency and captures outputs at the early
# one, and hold the reverse.
proc port_delays {inputs outputs input_max output_max input_min output_min} {
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk_ports -max $input_max $inputs
    set_input_delay -clock clk_ports -min $input_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk_ports -max $output_max $outputs
    set_output_delay -clock clk_ports -min $output_min $outputs
  }
}

proc boundary {allowance patterns} {
  global clock_period setup_uncertainty port_hold_uncertainty flop_output_min
  port_delays \
    [get_ports -quiet -filter "direction == input" $patterns] \
    [get_ports -quiet -filter "direction == output" $patterns] \
    $allowance [expr {$clock_period - $setup_uncertainty - $allowance}] \
    $flop_output_min [expr {$port_hold_uncertainty - $flop_output_min}]
}

# Registered outputs need only the flop's clock-to-output and the wire to the
# neighbour, so their receivers get the rest of the period.
set registered 300.0

# The two blocks name their unit ports apart, so each takes only its own
# boundaries. pa_mit is synthesized whole and has no unit boundaries.
if {![string match pa_trk* $design] && ![string match pa_mit* $design]} {

  # ==========================================================================
  # pa_top units
  # ==========================================================================

  # pa_ctrl to pa_frontend: tag, retune and start; fecfg
  boundary $registered {sched*_tag* sched*_retune* sched*_start* *_blank_cfg* *_taps* *_ntaps_m1*}

  # pa_frontend to pa_ctrl: selections and blanked count
  boundary $registered {sched*_sel* *_blank_count*}

  # pa_frontend to pa_mf: samples
  boundary $registered {samples*}

  # pa_ctrl to pa_code: code writes and preload request
  boundary $registered {writes_* codewr_* preload_request preload_cfg*}

  # pa_code to pa_ctrl: preload done; pa_code to pa_mf: window slice
  boundary $registered {preload_done preload_swapped window_slice*}

  # pa_mf to pa_code: window read, fold select, advance and swap
  boundary $registered {window_read window_fold_select* window_advance window_swap}

  # pa_ctrl to pa_mf: pass records; pa_mf to pa_ctrl: job end
  boundary $registered {pass_*}

  # pa_mf to pa_fft: dumps; pa_fft to pa_nc: spectrum; pa_nc to pa_peak: cells
  boundary $registered {dump_* spectrum_* cells_*}

  # pa_peak to pa_ctrl: written flags
  boundary $registered {results_written*}

  # pa_peak to pa_ctrl: result FIFO head and count. The head mux and the
  # pointer compare of the FIFO feed the register read mux, the interrupt and
  # the pop decision in pa_ctrl.
  boundary 900.0 {results_head* results_count*}

  # pa_ctrl to pa_peak: pop. The pop decision in pa_ctrl reads the head valid
  # flag, so this allowance covers the head allowance, the decision and the
  # wire back to the FIFO read pointer.
  boundary 1300.0 {results_pop}

} elseif {[string match pa_trk* $design]} {

  # ==========================================================================
  # pa_trk units
  # ==========================================================================

  # A registered output of a tracker unit gets 500 ps. Most of these buses
  # join one unit to the twelve lanes or the three channel memories across
  # the block, and in the unit layouts a flop took up to 340 ps to reach its
  # pin on the edge of a die with thousands of pins.
  set across 500.0

  # pa_trk_input to lanes, channel memories and pa_trk_ctrl: schedule
  boundary $across {sched_*}

  # pa_trk_chanmem to lanes: load. The state and configuration come from the
  # register-file macros through one gate, and the lane decodes some fields
  # before its load registers.
  boundary 900.0 {chan_load*}

  # Lanes to pa_trk_chanmem: state, started and missed
  boundary $across {chan_state* chan_started* chan_missed*}

  # Lanes to pa_trk_code: fetch requests
  boundary $across {fetch_req* fetch_addr*}

  # pa_trk_code to lanes: grant. The arbiter grants from the requests in the
  # same cycle, and the lane clears its request register on the grant, so
  # this allowance covers the request allowance and the arbiter.
  boundary 1500.0 {fetch_gnt*}

  # pa_trk_code to lanes: fetched words, straight from the code RAM macros
  boundary 900.0 {fetch_rvalid* fetch_rsource* fetch_rdata*}

  # Lanes to pa_trk_comb: dumps; pa_trk_comb to lanes: take
  boundary $across {dump_valid* dump_data* dump_take*}

  # pa_trk_comb to pa_trk_record: records. The record words are picked from
  # the combiner's result registers by a mux.
  boundary 600.0 {record_*}

  # pa_trk_record to pa_trk_ctrl: head record, count, lost mask and overflow.
  # The head comes from the FIFO macro and the count from a pointer compare,
  # and pa_trk_ctrl feeds both to its read mux and pop decision.
  boundary 900.0 {head_valid head_data* head_count* head_lost* head_overflow}

  # pa_trk_ctrl to pa_trk_record: pop and lost clear. The pop decision reads
  # the head valid flag, so this allowance covers the head allowance.
  boundary 1300.0 {head_pop lost_clear*}

  # pa_trk_ctrl to pa_trk_code: host accesses; pa_trk_code to pa_trk_ctrl:
  # acknowledge and read data from the code RAM macros
  boundary $across {hostcode_req hostcode_write hostcode_addr* hostcode_wdata*}
  boundary 900.0 {hostcode_ack hostcode_rdata*}

  # pa_trk_ctrl to pa_trk_chanmem: configuration accesses and commands
  boundary $across {cfg_req* cfg_write* cfg_fetch* cfg_channel* cfg_word* cfg_wdata* cfg_cmd*}

  # pa_trk_chanmem to pa_trk_ctrl: acknowledge, read data, fetched
  # configuration and events. The read data is a word of the macro row
  # picked by the word address from pa_trk_ctrl in the same cycle, so this
  # allowance covers the address allowance and the word mux.
  boundary 1100.0 {cfg_ack* cfg_rdata* cfg_config* cfg_event*}

  # pa_trk_ctrl to lanes: code family table
  boundary $across {families*}
}

# ---- Block ports ----
# The ADC, APB and interrupt ports of pa_top and pa_trk, which the input and
# control units carry on their own wrappers, and the sample outputs of pa_mit
# meet logic of the surrounding chip, which gets 30 % of the period on each
# side. Its flops are assumed to have no hold margin of their own.
set block_ports {adc* out_valid out0_* out1_* psel penable pwrite paddr* pwdata* pstrb* pprot* apb_p* pready prdata* pslverr irq}

port_delays \
  [get_ports -quiet -filter "direction == input" $block_ports] \
  [get_ports -quiet -filter "direction == output" $block_ports] \
  [expr {0.30 * $clock_period}] [expr {0.30 * $clock_period}] \
  $flop_output_min 0.0

# ---- Reset ----
# The synchronous reset fans out to every control register through a buffer
# tree, so it arrives early from its synchronizer and leaves the tree most of
# the period.
port_delays [get_ports rst_n] {} [expr {0.10 * $clock_period}] 0.0 $flop_output_min 0.0

# ---- Drive and load ----
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
