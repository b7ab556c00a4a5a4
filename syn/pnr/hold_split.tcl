# Hold endpoints before hold repair

# Load the snapshot that clock tree synthesis writes before its timing repair
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_pre_repair_hold_setup.odb 4_1_pre_repair_hold_setup.sdc
estimate_parasitics -placement

set margin $::env(HOLD_SLACK_MARGIN)
set clock [get_clocks clk]
set hold_uncertainties {60 30 20 10 0}
if {[info exists ::env(HOLD_SPLIT_UNCERTAINTIES)]} {
  set hold_uncertainties $::env(HOLD_SPLIT_UNCERTAINTIES)
}
set report_path [file join $::env(REPORTS_DIR) hold_split.rpt]
puts "pnr: hold split of $::env(DESIGN_NAME), repair target $margin ps"

# Tell a path by where it starts and ends, with a macro counted as a register
proc path_kind {path_end} {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  if {[$start is_top_level_port]} {
    return input
  }
  if {[$end is_top_level_port]} {
    return output
  }
  return register
}

# Keep the worst hold slack of each endpoint below the repair target, over both corners
proc failing_endpoints {margin} {
  array set worst {}
  foreach corner $::env(CORNERS) {
    set path_ends [find_timing_paths -path_delay min -corner $corner -group_path_count 10000000 \
      -endpoint_path_count 1 -slack_max [expr {$margin - 0.001}]]
    foreach path_end $path_ends {
      set slack [get_property $path_end slack]
      set endpoint [get_full_name [get_property $path_end endpoint]]
      if {![info exists worst($endpoint)] || $slack < [lindex $worst($endpoint) 0]} {
        set start [get_full_name [get_property $path_end startpoint]]
        set worst($endpoint) [list $slack [path_kind $path_end] [regsub {\[.*$} $start ""]]
      }
    }
  }
  return [array get worst]
}

# Repair hold on the snapshot at one uncertainty, as the hook after clock tree
# synthesis does, and count the buffers. The snapshot is not written back.
if {[info exists ::env(HOLD_SPLIT_TRIAL)]} {
  set uncertainty $::env(HOLD_SPLIT_TRIAL)
  set_clock_uncertainty -hold $uncertainty $clock
  set cells_before [llength [get_cells *]]
  repair_timing -hold -hold_margin $margin -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  set added [expr {[llength [get_cells *]] - $cells_before}]
  set trial_path [file join $::env(REPORTS_DIR) hold_trial_$uncertainty.rpt]
  set channel [open $trial_path w]
  puts $channel [format "hold uncertainty %s cells %d added %d hold %.1f" $uncertainty \
    $cells_before $added [worst_slack -min]]
  close $channel
  puts "pnr: hold uncertainty $uncertainty ps: $added cells added to $cells_before"
  puts "pnr: wrote $trial_path"
  exit
}

# Read the clock tree's insertion delay at each corner
set channel [open $report_path w]
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clock clk -corner $corner
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $text -> low high]} {
    error "no clock latency in the report of corner $corner"
  }
  set line [format "%s clock latency %.1f to %.1f ps" $corner $low $high]
  puts $channel "# $line"
  puts "pnr: $line"
}

# Count the endpoints that fail the repair target at each hold uncertainty
puts $channel "# hold uncertainty (ps), start or end, failing endpoints, worst slack (ps)"
puts $channel "# hold uncertainty (ps), input-port, port, failing endpoints"
foreach uncertainty $hold_uncertainties {
  set_clock_uncertainty -hold $uncertainty $clock
  array unset count
  array unset worst_kind
  array unset port_count
  array set failing [failing_endpoints $margin]
  foreach endpoint [array names failing] {
    lassign $failing($endpoint) slack kind start
    incr count($kind)
    if {$kind eq "input"} {
      incr port_count($start)
    }
    if {![info exists worst_kind($kind)] || $slack < $worst_kind($kind)} {
      set worst_kind($kind) $slack
    }
  }
  foreach kind {input register output} {
    if {![info exists count($kind)]} {
      set count($kind) 0
      set worst_kind($kind) 0
    }
    puts $channel [format "%s %s %d %.1f" $uncertainty $kind $count($kind) $worst_kind($kind)]
    puts [format "pnr: hold uncertainty %s ps, %s paths: %d endpoints below the target, worst %.1f ps" \
      $uncertainty $kind $count($kind) $worst_kind($kind)]
  }

  # List the input ports by the endpoints they leave below the target
  foreach port [lsort [array names port_count]] {
    puts $channel [format "%s input-port %s %d" $uncertainty $port $port_count($port)]
  }
  array unset failing
}
close $channel
puts "pnr: wrote $report_path"
