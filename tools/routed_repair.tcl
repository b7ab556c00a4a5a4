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
puts [format "pnr: after the routed repair, setup %.1f ps, hold %.1f ps" \
  [worst_slack -max] [worst_slack -min]]
