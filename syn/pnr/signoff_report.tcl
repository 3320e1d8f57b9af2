# =============================================================================
# signoff_report.tcl : routed figures in plain key and value lines
# =============================================================================

source syn/pnr/clock_pins.tcl

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# =============================================================================
# Cells and area
# =============================================================================

set physical_only {}
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_only [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
puts $report "utilization_percent [format %.1f [expr {[rsz::utilization] * 100}]]"

# =============================================================================
# Routing
# =============================================================================

# Nets of fewer than two pins carry no wire and count as routed
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# =============================================================================
# Slack per corner (ps)
# =============================================================================

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold  [sta::worst_slack -min -corner $corner]
  puts $report "setup_slack_ps_$corner [format %.1f $setup]"
  puts $report "hold_slack_ps_$corner [format %.1f $hold]"
}

# =============================================================================
# Port reference and macro clocks (ps)
# =============================================================================

# The reference is looked up again by name, and a register that repair has
# renamed or removed leaves these lines out, which fails the unit.
set file [open $::env(REPORTS_DIR)/4_port_reference.txt r]
set name [string trim [read $file]]
close $file
set registers [erw_clock_pins registers]
foreach pair $registers {
  set pin [lindex $pair 1]
  if {[get_full_name $pin] eq $name} {
    set late [get_property $pin arrival_max_rise]
    set early [get_property $pin arrival_min_rise]
    puts $report "port_reference_late_ps [format %.1f $late]"
    puts $report "port_reference_early_ps [format %.1f $early]"
  }
}
puts $report "register_clock_min_ps [format %.1f [lindex $registers 0 0]]"
puts $report "register_clock_max_ps [format %.1f [lindex $registers end 0]]"

# Lead of the earliest macro clock pin over the reference at the slow corner
set macro_pins [erw_clock_pins macros]
if {[llength $macro_pins] > 0 && [info exists late]} {
  puts $report "macro_clock_lead_ps [format %.1f [expr {$late - [lindex $macro_pins 0 0]}]]"
}

close $report
