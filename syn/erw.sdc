# =============================================================================
# erw.sdc : synthesis constraints of the top or one unit (ps)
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

source syn/erw_ports.sdc

# =============================================================================
# Reset
# =============================================================================

# The reset network is unbuffered until placement, so only data pins are timed
# here. Recovery and removal at the asynchronous pins are timed in layout.
set_false_path -to [all_registers -async_pins]
