# Timing repair on the routed design, run by the flow after detailed route
#
# The repair steps before routing time estimated wires, and the final report
# times extracted ones. laypnr's repair_routed_timing repairs setup and hold on
# extracted wires, routes the changed nets again and keeps only the rounds that
# gain, so that a path which closed on estimates and misses on the real wires
# is mended before the final report.
puts [format "pnr: timing repair on extracted wires, aiming at %s ps setup and %s ps hold" \
  $::env(ROUTED_SETUP_MARGIN) $::env(ROUTED_HOLD_MARGIN)]
repair_routed_timing \
  -setup_margin $::env(ROUTED_SETUP_MARGIN) \
  -hold_margin $::env(ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
# Show a slack with no path checked (a unit without registers has no hold path) as none
proc routed_slack {slack} {
  if {abs($slack) > 1e9} {
    return none
  }
  return [format "%.1f ps" $slack]
}
puts "pnr: after the routed repair, setup [routed_slack [worst_slack -max]], hold [routed_slack [worst_slack -min]]"
