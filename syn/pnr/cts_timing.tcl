# =============================================================================
# cts_timing.tcl : port budgets from the clock tree on
# =============================================================================

# =============================================================================
# Ports
# =============================================================================

# The tree of a unit laid out alone is not the tree of the top, which clocks
# the other side of each border as well. From here on the port budgets count
# from the clock at a register of the unit, so that an input does not gain
# the depth of the tree for setup and lose it for hold.
set period       [get_property [get_clocks clk] period]
set reference    [lindex [all_registers -edge_triggered -clock_pins] 0]
set port_options [list -reference_pin $reference]
source syn/erw_ports.sdc
puts "ports: timed from the clock at [get_full_name $reference]"
