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

# The border budget is shared with the synthesis runs of each unit. Its path
# counts from the top of the repository, where every run starts. The hook of
# the clock tree step times the ports from the clock at a register.
source syn/erw_ports.sdc

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_in
set_load 2.0 $data_out

# =============================================================================
# Reset
# =============================================================================

# The reset net stays unbuffered until placement, so only data pins are timed
# up to then. The hook of the clock tree step lifts this exception, and
# recovery and removal are timed from there on.
set_false_path -to [all_registers -async_pins]
