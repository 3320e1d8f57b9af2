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

# A unit run times its ports from the clock at the unit's registers, as the
# layout does from the clock tree on. Otherwise the estimate puts the
# registers behind a clock tree of its own (about 280 ps in the APP bank tile
# and the intake) while port delays count from the clock source, and every
# output path loses the tree. The top's clock tree is assumed to clock the
# units within the unit skew of the port budget file.
if {$::env(DESIGN_NAME) ne "erw_top"} {
  set_clock_latency 0 [get_clocks clk]
}

# =============================================================================
# Reset
# =============================================================================

# The reset network is unbuffered until placement, so only data pins are timed
# here. The port feeds the synchronizer alone, and recovery at the flops'
# asynchronous pins is timed after the reset tree is built. The top names its
# reset rst_ni and a unit with a release register of its own names it arst_ni.
set_false_path -from [get_ports -quiet {rst_ni arst_ni}]
set_false_path -to [all_registers -async_pins]
