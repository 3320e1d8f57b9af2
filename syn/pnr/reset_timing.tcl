# =============================================================================
# reset_timing.tcl : time the reset pins from the clock tree on
# =============================================================================

unset_path_exceptions -to [all_registers -async_pins]
puts "reset pins: recovery and removal timed from the clock tree on"
