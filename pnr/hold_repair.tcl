# Further hold repair after the flow's own, for a unit whose repairs run out of buffers

# The flow's repairs stop at the resizer's default of 20% of the cells in buffers, and
# fj_dwt_level needs more than that to clear hold at the fast corner. We repeat the hold
# repair with a larger allowance where the flow's repair ends, after the clock tree and
# after global route, at a margin above the flow's so that the detailed route, which took
# up to 16 ps from port paths here, does not take the path below zero.
set hold_repair_margin $::env(PNR_HOLD_REPAIR_MARGIN)
set hold_repair_buffers $::env(PNR_HOLD_REPAIR_BUFFERS)
set hold_repair_routed [grt::have_routes]

# Nets touched by the repair and the legalizer are routed again
if {$hold_repair_routed} {
  log_cmd estimate_parasitics -global_routing
  log_cmd global_route -start_incremental
} else {
  log_cmd estimate_parasitics -placement
}

log_cmd repair_timing -hold -hold_margin $hold_repair_margin \
  -max_buffer_percent $hold_repair_buffers -verbose
log_cmd detailed_placement
check_placement -verbose

if {$hold_repair_routed} {
  log_cmd global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_repair.rpt
  log_cmd estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
} else {
  log_cmd estimate_parasitics -placement
}
