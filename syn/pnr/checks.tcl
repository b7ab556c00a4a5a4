# Final checks of a unit

# Write whether every net is routed, where the wire loads come from, the
# counts of registers and hold buffers, and the worst setup and hold slack of
# each corner in ps
set report_path [file join $::env(REPORTS_DIR) 6_checks.rpt]
set channel [open $report_path w]
puts $channel "routed [expr {[design_is_routed] ? "yes" : "no"}]"

# Name the wires extracted only where the final report read its own SPEF.
# Without extraction rules it times on global route estimates instead.
set spef_path [file join $::env(RESULTS_DIR) 6_final.spef]
set extracted [expr {[env_var_exists_and_non_empty RCX_RULES] && !$::env(SKIP_DETAILED_ROUTE)
                     && [file isfile $spef_path] && [file size $spef_path] > 0}]
puts $channel "parasitics [expr {$extracted ? "extracted" : "estimated"}]"

puts $channel "registers [llength [all_registers]]"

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

# Keep the constraints that the slacks above were timed under
set sdc_path [file join $::env(REPORTS_DIR) 6_checks.sdc]
write_sdc -no_timestamp $sdc_path
puts "pnr: wrote $sdc_path"

# Check the final layout, fillers and any repair after routing included,
# against the rules that the router keeps
set drc_path [file join $::env(REPORTS_DIR) 6_drc.rpt]
drt::check_drc -output_file $drc_path
puts "pnr: wrote $drc_path"
