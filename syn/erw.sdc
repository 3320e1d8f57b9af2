# =============================================================================
# erw.sdc : clock and port constraints, ASAP7 slow corner (ps)
# =============================================================================

set period 1739
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Ports see a fifth of the period outside the block on both sides
set data_in  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -max [expr {$period * 0.2}] -clock clk $data_in
set_input_delay  -min 20 -clock clk $data_in
set_output_delay -max [expr {$period * 0.2}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# The asynchronous reset is released through the reset synchronizer
set_false_path -from [get_ports rst_ni]
