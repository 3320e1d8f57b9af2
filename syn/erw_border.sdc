# =============================================================================
# erw_border.sdc : unit constraints with half the period at each port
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

# Each side of a unit border gets half the period, so the two sides of any
# border path add up to the whole period. A unit that meets the clock here
# meets it on every border with a unit that also does.
set data_in  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_out [all_outputs]

set_input_delay  -max [expr {$period * 0.5}] -clock clk $data_in
set_input_delay  -min 20                     -clock clk $data_in
set_output_delay -max [expr {$period * 0.5}] -clock clk $data_out
set_output_delay -min 20                     -clock clk $data_out

# =============================================================================
# Reset
# =============================================================================

# Recovery at the asynchronous pins is timed after the reset tree is built
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
