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
# here. The port feeds the synchronizer alone, and recovery at the flops'
# asynchronous pins is timed after the reset tree is built. The top names its
# reset rst_ni and a unit with a release register of its own names it arst_ni.
set_false_path -from [get_ports -quiet {rst_ni arst_ni}]
set_false_path -to [all_registers -async_pins]
