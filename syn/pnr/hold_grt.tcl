# Hold repair after global route

# Repair hold once more on global-route wires with a larger buffer allowance,
# for the same reason as after clock tree synthesis
estimate_parasitics -global_routing
global_route -start_incremental
puts "pnr: hold repair after global route"
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)

# Win back setup only where hold took it
if {[worst_slack -max] < 0} {
  puts "pnr: setup repair after hold repair"
  repair_timing -setup -setup_margin $::env(SETUP_SLACK_MARGIN) -skip_buffer_removal
}

# Legalize and route the changed nets
detailed_placement
global_route -end_incremental -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold.rpt
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
puts [format "pnr: after global route, setup %.1f ps, hold %.1f ps" [worst_slack -max] [worst_slack -min]]
