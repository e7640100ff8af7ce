# Periphery hold repair past the buffer budget
# The flow's hold repair stops at a budget of buffers, a share of the
# instances, and at 10 columns the link pipes need more than that, so some
# link inputs were left short of the margin and missed hold after routing. We
# repeat the repair here, on the global routes, with twice the budget.

log_cmd estimate_parasitics -global_routing
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose

# Place and route the new buffers
log_cmd global_route -start_incremental
log_cmd detailed_placement
log_cmd global_route -end_incremental
