# =============================================================================
# erw_ports.sdc : port budgets of the top and of every unit border
# =============================================================================

# A border between two units is split in half, so that the producer's path to
# its output and the consumer's path from its input add up to the period.
# The ports of the top face the system, which is given a fifth of the period
# on each side. A unit port that is also a port of the top keeps that budget.
#
# The clock tree of the top may clock one unit up to unit_skew later than
# another, each unit taken at the median insertion delay of its registers. An
# output must stay unchanged for border_hold after the edge of its own unit,
# so an input can change as early as border_hold less unit_skew after the
# edge of the unit that reads it. For setup the skew is covered by the clock
# uncertainty that both sides of a border count.
set border_share 0.5
set system_share 0.2
set border_hold  30
set unit_skew    30

set output_hold $border_hold
set input_hold  [expr {$border_hold - $unit_skew}]

set system_inputs  {s_axil_*_i m_axi_*_i s_axis_*_i m_axis_*_i}
set system_outputs {s_axil_*_o m_axi_*_o s_axis_*_o m_axis_*_o irq_o}

# Options of every port delay. From the clock tree on, the layout adds the
# clock pin of the unit's median register as reference (syn/pnr/cts_timing.tcl).
if {![info exists port_options]} {
  set port_options {}
}

# =============================================================================
# Unit borders
# =============================================================================

set data_in  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_out [all_outputs]

set_input_delay  -max [expr {$period * $border_share}] -clock clk {*}$port_options $data_in
set_input_delay  -min $input_hold                      -clock clk {*}$port_options $data_in
set_output_delay -max [expr {$period * $border_share}] -clock clk {*}$port_options $data_out
set_output_delay -min [expr {-$output_hold}]           -clock clk {*}$port_options $data_out

# =============================================================================
# Ports of the top
# =============================================================================

foreach pattern $system_inputs {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] > 0} {
    set_input_delay -max [expr {$period * $system_share}] -clock clk {*}$port_options $ports
    set_input_delay -min $input_hold                      -clock clk {*}$port_options $ports
  }
}
foreach pattern $system_outputs {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$period * $system_share}] -clock clk {*}$port_options $ports
    set_output_delay -min [expr {-$output_hold}]           -clock clk {*}$port_options $ports
  }
}
