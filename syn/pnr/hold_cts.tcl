# Hold repair after clock tree synthesis

# Repair hold once more with a larger buffer allowance. The flow's own repair
# stops at its default cap of 20 percent, which can leave hold failing at the
# hold uncertainty of the constraints.
estimate_parasitics -placement
puts "pnr: hold repair after clock tree synthesis"
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)

# Win back setup only where hold took it
if {[worst_slack -max] < 0} {
  puts "pnr: setup repair after hold repair"
  repair_timing -setup -setup_margin $::env(SETUP_SLACK_MARGIN) -skip_buffer_removal
}

# Legalize the new buffers
detailed_placement
check_placement -verbose
puts [format "pnr: after clock tree synthesis, setup %.1f ps, hold %.1f ps" [worst_slack -max] [worst_slack -min]]
