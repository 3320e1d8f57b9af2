# =============================================================================
# cts_timing.tcl : port budgets from the clock tree on
# =============================================================================

source syn/pnr/clock_pins.tcl

# =============================================================================
# Ports
# =============================================================================

# The tree of a unit laid out alone is not the tree of the top, which clocks
# the other side of each border as well. From the tree on, the port budgets
# count from the clock at the register of median insertion delay, the point
# at which the top's tree meets the unit (syn/erw_ports.sdc).
#
# The flow runs the repair of the tree step in the same call as the tree, with
# no hook between them. The reference is therefore set by a trace on the tree
# command, so that the repair already sees it.
proc erw_port_reference {args} {
  estimate_parasitics -placement
  set reference [erw_median_register]
  set period [get_property [get_clocks clk] period]
  set port_options [list -reference_pin $reference]
  source syn/erw_ports.sdc

  set name [get_full_name $reference]
  set latency [get_property $reference arrival_max_rise]
  set file [open $::env(REPORTS_DIR)/4_port_reference.txt w]
  puts $file $name
  close $file
  puts "ports: timed from the clock at $name, [format %.1f $latency] ps at the slow corner"
}

trace add execution clock_tree_synthesis leave erw_port_reference
