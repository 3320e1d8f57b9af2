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
# the clock tree step times the ports from the clock at the median register.
source syn/erw_ports.sdc

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_in
set_load 2.0 $data_out

# Unlike syn/erw.sdc, these constraints time recovery and removal at the
# asynchronous pins from the start. Each unit releases its reset through a
# register of its own, so the reset net is a one-cycle path that placement
# buffers like any other.
