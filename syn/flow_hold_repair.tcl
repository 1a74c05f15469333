# Further hold repair of the flow table on global route wires
#
# The flow's own repair stops at its limit of 20 % of the instances in hold
# buffers, with registers still short at the BC corner. We repair hold once
# more with a higher limit and the same margin, then legalize the new buffers
# and route their nets as the flow does after its own repair.
log_cmd estimate_parasitics -global_routing
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose

log_cmd global_route -start_incremental
log_cmd detailed_placement
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_repair.rpt
check_placement -verbose

# The flow wrote its guides before this hook
log_cmd estimate_parasitics -global_routing
report_worst_slack -min
write_guides $::env(RESULTS_DIR)/route.guide
