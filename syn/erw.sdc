# =============================================================================
# erw.sdc : clock and port constraints, ASAP7 slow corner (ps)
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

set period 1739
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# =============================================================================
# Ports
# =============================================================================

# Ports see a fifth of the period outside the block on both sides
set data_in  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_out [all_outputs]

set_input_delay  -max [expr {$period * 0.2}] -clock clk $data_in
set_input_delay  -min 20                     -clock clk $data_in
set_output_delay -max [expr {$period * 0.2}] -clock clk $data_out
set_output_delay -min 20                     -clock clk $data_out

# =============================================================================
# Reset
# =============================================================================

# The reset network is unbuffered until placement, so only data pins are timed
# here. The port feeds the synchronizer alone, and recovery at the flops'
# asynchronous pins is timed after the reset tree is built.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
