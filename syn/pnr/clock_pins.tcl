# =============================================================================
# clock_pins.tcl : clock arrival at the registers and macros
# =============================================================================

# Clock pins of edge-triggered registers and of macros, each as a list of
# {arrival pin} pairs sorted by the late arrival at the slow corner
proc erw_clock_pins {kind} {
  set found {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set inst [sta::sta_to_db_inst [get_cells -of_objects $pin]]
    set is_macro [[$inst getMaster] isBlock]
    if {($kind eq "macros") == $is_macro} {
      lappend found [list [get_property $pin arrival_max_rise] $pin]
    }
  }
  return [lsort -real -index 0 $found]
}

proc erw_median_register {} {
  set registers [erw_clock_pins registers]
  if {[llength $registers] == 0} {
    error "no register clock pins to take the port reference from"
  }
  return [lindex $registers [expr {[llength $registers] / 2}] 1]
}
