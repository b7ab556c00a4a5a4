# Reset timing after placement

# Take back the reset exception of the constraints. Placement has buffered the
# reset net by now, so recovery and removal are timed and repaired from here on.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports]} {
  unset_path_exceptions -from $reset_ports
  puts "pnr: rst_ni is timed from clock tree synthesis on"
}
