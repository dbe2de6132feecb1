# ============================================================================
# signoff.tcl : routed-layout checks at the slow and fast corners
# ============================================================================

# ---- Settings ----
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "signoff.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

set work_dir [setting LAYOUT_DIR]
set top      [setting LAYOUT_TOP]
set sdc_file [setting LAYOUT_SDC]
set wc_libs  [setting WC_LIBS]
set bc_libs  [setting BC_LIBS]

set results_dir $work_dir/results/asap7/$top/base
set reports_dir $work_dir/reports/asap7/$top/base
set logs_dir    $work_dir/logs/asap7/$top/base
set failures    {}

proc require_file {path} {
  if {![file exists $path]} {
    puts stderr "signoff.tcl: $path is missing"
    exit 1
  }
}

foreach path [list $results_dir/6_final.odb $results_dir/6_final.spef $reports_dir/5_route_drc.rpt] {
  require_file $path
}

# ---- Design and corners ----
# Each corner is a scene that times its own libraries against its own mode,
# the constraints read with that corner's port latencies.
read_db $results_dir/6_final.odb
foreach lib $wc_libs {
  read_liberty $lib
}
foreach lib $bc_libs {
  if {$lib ni $wc_libs} {
    read_liberty $lib
  }
}
foreach corner {WC BC} {
  set ::timing_corner $corner
  read_sdc -mode $corner $sdc_file
  set_mode $corner
  set_propagated_clock [all_clocks]
}
unset ::timing_corner

# The flow extracts one set of parasitics, so both corners take the same RC.
read_spef -name extracted $results_dir/6_final.spef
define_scene WC -mode WC -liberty $wc_libs -spef extracted
define_scene BC -mode BC -liberty $bc_libs -spef extracted
set_mode WC

# ---- Routing ----
# A signal net with two or more pins needs a wire.
set block    [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted net [$net getName]"
    }
  }
}
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# Each violation in the router's report starts with its type.
set channel [open $reports_dir/5_route_drc.rpt r]
set drc_count [llength [regexp -all -inline -line {^\s*violation type} [read $channel]]]
close $channel
if {$drc_count > 0} {
  lappend failures "$drc_count routing violations"
}

# ---- Timing ----
# Reports of one scene take the clocks of the mode of commands, so each
# corner's mode is made that mode first.
set rows {}
foreach corner {WC BC} {
  set_mode $corner
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -scene $corner]
    lappend rows [format "%-8s %-6s %10.1f" $corner $check $slack]
    if {$slack < 0.0} {
      lappend failures "$check slack $slack ps at $corner"
      report_checks -scenes $corner -path_delay $min_max -group_path_count 5 \
        -format summary -digits 1
    }
  }
}

# ---- Constraint coverage ----
# The constraints name ports by pattern, so a port that no pattern matches
# would go untimed. Every warning of the constraint check fails, and so does
# a line of its report that is neither a warning nor one of the objects
# that a warning lists.
foreach corner {WC BC} {
  set_mode $corner
  sta::redirect_string_begin
  set check_error [catch {
    check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay
  } check_message]
  set check_report [sta::redirect_string_end]
  puts "constraint check at $corner"
  puts $check_report
  if {$check_error} {
    lappend failures "constraint check at $corner did not run: $check_message"
    continue
  }
  foreach line [split $check_report "\n"] {
    if {[regexp {^Warning: There (?:are|is) (\d+) (.*)\.$} $line -> count what]} {
      lappend failures "$count $what at $corner"
    } elseif {![regexp {^(\s+\S+)?\s*$} $line]} {
      lappend failures "unparsed constraint check line at $corner: $line"
    }
  }
}
set_mode WC

# ---- Port paths ----
# The worst paths from the inputs and to the outputs show how much of each
# boundary budget the unit uses.
foreach corner {WC BC} {
  set_mode $corner
  foreach {ends ports} [list from [all_inputs -no_clocks] to [all_outputs]] {
    puts "port paths $ends ports at $corner"
    report_checks -scenes $corner -path_delay min_max -$ends $ports \
      -group_path_count 12 -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 1
  }
}

# ---- Clock tree ----
# The port budgets assume an insertion delay for the flops beyond the ports,
# which the unit's own tree is compared with here.
foreach corner {WC BC} {
  set_mode $corner
  puts "clock tree at $corner"
  report_clock_latency -clock clk -scenes $corner -digits 1
}

# The assumed figures are the median clock arrivals at the register clock
# pins, the latest over the corners (slow) and the earliest (fast).
set slow_arrivals {}
set fast_arrivals {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend slow_arrivals [get_property $pin arrival_max_rise]
  lappend fast_arrivals [get_property $pin arrival_min_rise]
}
set middle [expr {[llength $slow_arrivals] / 2}]
set insertion_rows [list \
  [format "insertion_median WC %6.1f" [lindex [lsort -real $slow_arrivals] $middle]] \
  [format "insertion_median BC %6.1f" [lindex [lsort -real $fast_arrivals] $middle]]]

# ---- Summary ----
puts [format "%-8s %-6s %10s" corner check slack_ps]
foreach row $rows {
  puts $row
}
puts [join $insertion_rows "\n"]
puts "unrouted_nets   $unrouted"
puts "drc_violations  $drc_count"

# Fill, decap and tap cells carry no logic and are not counted as cells.
set cells  0
set macros 0
foreach inst [$block getInsts] {
  switch [[$inst getMaster] getType] {
    CORE    { incr cells }
    BLOCK   { incr macros }
  }
}
puts "cells           $cells"
puts "macros          $macros"

# The router's cell report gives the area of each kind of cell. Fill, tap
# and decap cells and the macros are left out of the standard-cell area, and
# the kinds must add up to the report's total.
sta::redirect_string_begin
report_cell_usage
set usage [sta::redirect_string_end]
puts $usage
set cell_area  0.0
set kinds_area 0.0
set total_area {}
foreach {line kind area} [regexp -all -inline -line {^\s*(\S.*?)\s+\d+\s+([0-9.]+)\s*$} $usage] {
  if {$kind eq "Total"} {
    set total_area $area
    continue
  }
  set kinds_area [expr {$kinds_area + $area}]
  if {![regexp {^(Fill|Tap|Decap|Endcap|Macro)} $kind]} {
    set cell_area [expr {$cell_area + $area}]
  }
}
if {$total_area eq "" || abs($total_area - $kinds_area) > 0.1} {
  puts stderr "signoff.tcl: the cell report does not add up to its total"
  exit 1
}
puts [format "cell_area       %.1f" $cell_area]

# Hold buffers are counted from the repair lines of the flow's stage logs.
set hold_buffers 0
set repair_lines 0
foreach log [glob -nocomplain $logs_dir/*.log] {
  if {[string match *.tmp.log $log]} {
    continue
  }
  set channel [open $log r]
  foreach {line count} [regexp -all -inline -line {Inserted (\d+) hold buffers} [read $channel]] {
    incr hold_buffers $count
    incr repair_lines
  }
  close $channel
}
if {$repair_lines == 0} {
  puts stderr "signoff.tcl: no hold repair line in $logs_dir"
  exit 1
}
puts "hold_buffers    $hold_buffers"

if {[llength $failures] > 0} {
  puts stderr "signoff: failed, [join $failures {, }]"
  exit 1
}
puts "signoff: passed"
