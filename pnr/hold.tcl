# =============================================================================
# hold.tcl : hold repair after global routing, without the buffer cap
# =============================================================================
# Ports are timed from the clock's source edge while their registers sit
# 140 to 400 ps down the tree, so most input bits take a chain of hold
# buffers. The flow's own repair stops at a buffer count of a fifth of the
# cells, so it runs again here without that cap.

set hold_margin  0
set setup_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}
if {[info exists ::env(SETUP_SLACK_MARGIN)]} {
  set setup_margin $::env(SETUP_SLACK_MARGIN)
}

# Repair on global-route wires
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $hold_margin -setup_margin $setup_margin \
  -max_buffer_percent 100 -verbose

# Placement and routes of the new buffers
global_route -start_incremental
detailed_placement
check_placement
global_route -end_incremental

# Guides of the final global route
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
