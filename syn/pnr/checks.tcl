# Final checks of a unit

# Write whether every net is routed, the count of hold buffers, and the worst
# setup and hold slack of each corner in ps
set report_path [file join $::env(REPORTS_DIR) 6_checks.rpt]
set channel [open $report_path w]
puts $channel "routed [expr {[design_is_routed] ? "yes" : "no"}]"

# Count the buffers of hold repair, which it names hold1, hold2 and so on
set hold_buffers 0
foreach cell [get_cells -quiet hold*] {
  if {[regexp {^hold[0-9]+$} [get_full_name $cell]]} {
    incr hold_buffers
  }
}
puts $channel "hold buffers $hold_buffers"

foreach corner $::env(CORNERS) {
  puts $channel [format "%s setup %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "%s hold %.1f" $corner [worst_slack -min -corner $corner]]
}
close $channel
puts "pnr: wrote $report_path"
