# ============================================================================
# synth.tcl : synthesis of one build at the slow corner
# ============================================================================

# ---- Settings from make ----
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

# A block without parameters leaves SYNTH_PARAMETERS empty.
proc optional_setting {name} {
  if {![info exists ::env($name)]} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

set top        [setting SYNTH_TOP]
set file_lists [setting SYNTH_FILE_LISTS]
set parameters [optional_setting SYNTH_PARAMETERS]
set cell_libs  [setting SYNTH_CELL_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set macros     [setting SYNTH_MACROS]
set reset      [setting SYNTH_RESET]
set dont_use   [setting SYNTH_DONT_USE]
set tie_cells  [setting SYNTH_TIE_CELLS]
set sdc_file   [setting SYNTH_SDC]
set out_dir    [setting SYNTH_OUT]
set threads    [setting SYNTH_THREADS]

# ---- Libraries ----
# Standard cells go first because the first library sets the time unit (ps),
# and the macros' files are in ns.
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}
set_dont_use $dont_use
set_tie_cells -high [lrange $tie_cells 0 1] -low [lrange $tie_cells 2 3]
set_thread_count $threads

# ---- Design ----
# File lists hold one source or include folder a line, with # or // comments.
proc read_file_list {path} {
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  return $words
}

set sources     {}
set rtl_options {}
foreach list $file_lists {
  foreach word [read_file_list $list] {
    if {[regexp {^\+incdir\+(.*)$} $word -> folder]} {
      lappend rtl_options -include [string trimright $folder +]
    } elseif {[string match -I* $word]} {
      lappend rtl_options -include [string range $word 2 end]
    } else {
      lappend sources $word
    }
  }
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
set_reset_inputs $reset
set_design_rules -same_polarity
read_rtl -top $top {*}$rtl_options {*}$sources
read_sdc $sdc_file

# ---- Build ----
synthesize -stages $out_dir/stages

# ---- Results ----
report_results                      > $out_dir/results.rpt
report_cell_usage                   > $out_dir/cells.rpt
report_design_area                  > $out_dir/area.rpt
report_memories                     > $out_dir/memories.rpt
report_estimate -path_count 10      > $out_dir/estimate.rpt
report_checks -path_delay max -path_count 10 -group_path_count 10 > $out_dir/paths_max.rpt
report_checks -path_delay min -path_count 10 -group_path_count 10 > $out_dir/paths_min.rpt
report_wns                          > $out_dir/wns.rpt
report_tns                          > $out_dir/tns.rpt

# ---- Area by kind ----
# The cell report lists count, area and cell name a line. Macros are counted
# apart from standard cells, with their bits taken from the RxC in the name.
set cell_area  0.0
set macro_area 0.0
set macro_bits 0
set macro_rows {}
set total_area {}
set channel [open $out_dir/cells.rpt r]
foreach line [split [read $channel] "\n"] {
  if {[llength $line] != 3 || ![string is integer [lindex $line 0]]} {
    continue
  }
  lassign $line count area cell
  if {![string is double $area]} {
    continue
  }
  if {$cell eq "cells"} {
    set total_area $area
  } elseif {$cell in $macros} {
    regexp {_(\d+)x(\d+)$} $cell -> words width
    set bits [expr {$count * $words * $width}]
    set macro_area [expr {$macro_area + $area}]
    set macro_bits [expr {$macro_bits + $bits}]
    lappend macro_rows [format "%-24s %6d %12.3f %10d" $cell $count $area $bits]
  } elseif {![string match *ASAP7* $cell]} {
    puts stderr "synth.tcl: cell $cell is neither a listed macro nor a standard cell"
    exit 1
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
close $channel
if {$total_area eq "" || abs($total_area - $cell_area - $macro_area) > 0.01} {
  puts stderr "synth.tcl: the cell report does not add up to its total"
  exit 1
}

set channel [open $out_dir/area_split.rpt w]
puts $channel [format "%-24s %6s %12s %10s" kind count area_um2 bits]
foreach row $macro_rows {
  puts $channel $row
}
puts $channel [format "%-24s %6s %12.3f %10d" macros - $macro_area $macro_bits]
puts $channel [format "%-24s %6s %12.3f %10s" standard_cells - $cell_area -]
close $channel

write_netlist $out_dir/$top.v
