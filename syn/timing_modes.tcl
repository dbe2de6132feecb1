# ============================================================================
# timing_modes.tcl : one timing mode and scene per corner
# ============================================================================

# The port latencies of pa_top.sdc differ by corner, so before the clock tree
# and before global routing the constraints are read again, once for each
# corner into a mode of its own, and each corner's scene times its own
# libraries against its own mode. The flow reads the slow corner's libraries
# alone, because corners defined when the libraries are read would all stay
# in the one mode of the stage's constraints.
set sdc_file [file join [file dirname [info script]] pa_top.sdc]

# ---- Clocks behind the tree ----
# The stage's own constraints tell which clocks the tree has propagated.
set propagated {}
foreach clock [all_clocks] {
  if {[get_property $clock is_propagated]} {
    lappend propagated [get_name $clock]
  }
}

# ---- Libraries of the fast corner ----
foreach lib $::env(BC_LIB_FILES) {
  if {$lib ni $::env(LIB_FILES)} {
    read_liberty $lib
  }
}

# ---- Modes and scenes ----
# The fast corner comes first. With the slow corner's scene first, the tree
# builder delayed the trees of pa_code and pa_trk_chanmem toward the late end
# of the slow corner's port latency, so that a higher figure would only have
# moved the tree with it.
foreach corner {BC WC} {
  set ::timing_corner $corner
  read_sdc -mode $corner $sdc_file
  set_mode $corner
  foreach clock $propagated {
    set_propagated_clock [get_clocks $clock]
  }
}
unset ::timing_corner

define_scene BC -mode BC -liberty $::env(BC_LIB_FILES)
define_scene WC -mode WC -liberty $::env(WC_LIB_FILES)

# The stage writes the constraints of the mode of commands at its end, and
# the next stage reads those before this script replaces them.
set_mode WC

# The flow's metric reports call report_power without naming a scene, which
# the timer refuses where there are several, so this stage writes none.
set ::env(SKIP_REPORT_METRICS) 1
