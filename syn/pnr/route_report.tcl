# =============================================================================
# route_report.tcl : violations left by the detailed router
# =============================================================================

set report [open $::env(REPORTS_DIR)/5_route_signoff.rpt w]
puts $report "drc_violations [detailed_route_num_drvs]"
close $report
