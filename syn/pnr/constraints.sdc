# =============================================================================
# constraints.sdc : clock and port timing of one unit (ps)
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

set period 1739
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 20 [get_clocks clk]

# =============================================================================
# Ports
# =============================================================================

# A neighbouring unit is taken to spend a fifth of the period on each side
# at the slow corner, and to hold its data for at least 30 ps
set inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]

set_input_delay  -max [expr {$period * 0.2}] -clock clk $inputs
set_input_delay  -min 30                     -clock clk $inputs
set_output_delay -max [expr {$period * 0.2}] -clock clk $outputs
set_output_delay -min -30                    -clock clk $outputs

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# =============================================================================
# Reset
# =============================================================================

# The reset net stays unbuffered until placement, so only data pins are timed
# up to then. The hook of the clock tree step lifts this exception, and
# recovery and removal are timed from there on.
set_false_path -to [all_registers -async_pins]
