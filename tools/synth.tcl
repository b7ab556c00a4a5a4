# Synthesis with gatesyn

proc fail {message} {
  puts stderr "synth: FAIL: $message"
  exit 1
}

proc note {message} {
  puts "synth: $message"
}

# Read the words of the command line
array set opt {dont_use {} threads 1 macro_libs {} stages {} max_slew {} keep {}}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    fail "argument '$word' is not key=value"
  }
  set opt($key) $value
}
foreach key {top files sdc out target cell_libs} {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    fail "argument $key= is missing"
  }
}
file mkdir $opt(out)

# Read the file list: one source a line, comments with // or #
proc read_file_list {list_file} {
  if {![file readable $list_file]} {
    fail "cannot read file list $list_file"
  }
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  set sources {}
  set number 0
  foreach line [split $text "\n"] {
    incr number
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line] || [llength $line] != 1} {
      fail "$list_file:$number: only plain source paths are understood: '$line'"
    }
    if {![file readable $line]} {
      fail "$list_file:$number: no such source: $line"
    }
    lappend sources $line
  }
  if {![llength $sources]} {
    fail "$list_file names no source"
  }
  return $sources
}

# Load the libraries, standard cells first since they set the time unit
note "reading [llength $opt(cell_libs)] cell and [llength $opt(macro_libs)] macro libraries"
foreach lib [concat $opt(cell_libs) $opt(macro_libs)] {
  if {![file readable $lib]} {
    fail "cannot read library $lib"
  }
}
read_liberty $opt(cell_libs)
set cell_libraries [get_libs *]
set macro_cells {}
if {[llength $opt(macro_libs)]} {
  read_liberty $opt(macro_libs)
  foreach library [get_libs *] {
    if {[lsearch -exact $cell_libraries $library] < 0} {
      foreach cell [get_lib_cells [get_full_name $library]/*] {
        lappend macro_cells [get_name $cell]
      }
    }
  }
}
if {[llength $opt(dont_use)]} {
  set_dont_use $opt(dont_use)
}

# Keep every register in the polarity of the source
set_design_rules -same_polarity
set_thread_count $opt(threads)

# Name the sources
set sources [read_file_list $opt(files)]
note "reading [llength $sources] sources, top $opt(top)"
read_rtl -top $opt(top) $sources

# Keep the named modules in place, each built with the times of the whole
# design, so that their ports survive into the netlist and can be timed
if {[llength $opt(keep)]} {
  note "keeping the borders of [llength $opt(keep)] modules in place"
  set_keep_hierarchy -in_place $opt(keep)
}

# Make a query that names nothing an error while the constraints are read.
# The tool only warns there, and a constraint would silently go missing.
proc strict_queries {on} {
  foreach query {get_ports get_pins get_cells get_nets get_clocks} {
    if {$on} {
      rename $query loose_$query
      proc $query {args} [string map [list QUERY $query] {
        set found [loose_QUERY {*}$args]
        if {![llength $found] && [lsearch -exact $args -quiet] < 0} {
          error "QUERY names nothing: $args"
        }
        return $found
      }]
    } else {
      rename $query {}
      rename loose_$query $query
    }
  }
}

# Apply the constraints; a line that fails ends the run
proc apply_constraints {sdc_file} {
  source $sdc_file
}
if {![file readable $opt(sdc)]} {
  fail "cannot read constraints $opt(sdc)"
}
note "applying $opt(sdc)"
link_design
strict_queries 1
if {[catch {apply_constraints $opt(sdc)} message]} {
  fail "constraints $opt(sdc): $message"
}
strict_queries 0

# Buffer large fan-outs in the netlist instead of leaving them to layout, so
# the reports time them buffered. Only a slew limit on the whole design steers
# the tool's buffering, not the limits of the cells, and nets into the data
# pins of registers and macros also need the pin_trees figure of the estimate.
if {$opt(max_slew) ne ""} {
  note "buffering to a slew of $opt(max_slew) ps on every net"
  set_max_transition $opt(max_slew) [current_design]
  set_layout_estimate -figures {pin_trees 2}
}

# Every clock, real or virtual, must share one period
set clocks [get_clocks *]
if {![llength $clocks]} {
  fail "no clock in $opt(sdc)"
}
set period [get_property [lindex $clocks 0] period]
foreach clock $clocks {
  if {[get_property $clock period] != $period} {
    fail "clock [get_full_name $clock] has a period of [get_property $clock period] ps, not $period ps"
  }
}

# Build the netlist
note "synthesizing $opt(top) at a clock of $period ps"
if {$opt(stages) ne ""} {
  file mkdir $opt(stages)
  note "writing the inner stages for the equivalence checker to $opt(stages)"
  synthesize -stages $opt(stages)
} else {
  synthesize
}

# Take the aim off, so the rules report holds the nets to the cells' limits
if {$opt(max_slew) ne ""} {
  set_max_transition 1e9 [current_design]
}

set netlist [file join $opt(out) $opt(top).v]
write_netlist $netlist

# Write the reports
set rpt(results) [file join $opt(out) results.rpt]
set rpt(area) [file join $opt(out) area.rpt]
set rpt(timing) [file join $opt(out) timing.rpt]
set rpt(endpoints) [file join $opt(out) endpoints.rpt]
set rpt(estimate) [file join $opt(out) estimate.rpt]
set rpt(rules) [file join $opt(out) design_rules.rpt]
set rpt(units) [file join $opt(out) units.rpt]

report_results > $rpt(results)
report_design_area > $rpt(area)
# List the cells once for the whole design, also where modules are kept
if {[llength $opt(keep)]} {
  report_cell_usage -flat >> $rpt(area)
} else {
  report_cell_usage >> $rpt(area)
}
report_worst_slack > $rpt(timing)
report_tns >> $rpt(timing)
report_checks -path_count 20 >> $rpt(timing)
report_checks -path_count 1000000 -format end > $rpt(endpoints)
report_estimate -path_count 4 > $rpt(estimate)
report_check_types -violators > $rpt(rules)

# Read a report back, failing if it is missing or empty
proc report_lines {path} {
  if {![file readable $path]} {
    fail "report $path was not written"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set lines {}
  foreach line [split $text "\n"] {
    if {[string trim $line] ne "" && ![string match "#*" $line]} {
      lappend lines $line
    }
  }
  if {![llength $lines]} {
    fail "report $path is empty"
  }
  return $lines
}

# Find the figures of a report; a missing or malformed line fails
proc report_figures {path pattern what} {
  set found {}
  foreach line [report_lines $path] {
    if {[regexp $pattern $line -> value]} {
      if {![string is double -strict $value]} {
        fail "$path: $what is '$value', not a number"
      }
      lappend found $value
    }
  }
  if {![llength $found]} {
    fail "$path: no line with $what"
  }
  return $found
}

proc report_figure {path pattern what} {
  set found [report_figures $path $pattern $what]
  if {[llength $found] != 1} {
    fail "$path: expected one line with $what, found [llength $found]"
  }
  return [lindex $found 0]
}

set number {([-+0-9.eE]+|none)}
set cells [report_figure $rpt(results) "^cells $number\$" "the cell count"]
set registers [report_figure $rpt(results) "^registers $number\$" "the register count"]
set results_area [report_figure $rpt(results) "^area $number\$" "the area"]
set results_slack [report_figure $rpt(results) "^worst slack $number\$" "the worst slack"]
set area [report_figure $rpt(area) "^area $number\$" "the area"]
set slack [report_figure $rpt(timing) "^worst slack $number\$" "the worst slack"]
set tns [report_figure $rpt(timing) "^tns $number\$" "the total negative slack"]
set estimate_slack [tcl::mathfunc::min {*}[report_figures $rpt(estimate) \
    "^Path from .* slack $number\$" "a path of the layout estimate"]]
set chip_area [report_figure $rpt(area) \
    "^ *Chip area for module .*: $number\$" "the chip area"]

# Count the nets over the library limits, which layout buffers
set rule_counts {}
foreach rule {max_slew max_capacitance max_fanout} {
  lappend rule_counts [report_figure $rpt(rules) \
      "^$rule: $number nets are over the limit\$" "the $rule count"]
}
lassign $rule_counts slew_nets capacitance_nets fanout_nets

# Add up the macro area from the cell usage
set macro_area 0.0
foreach line [report_lines $rpt(area)] {
  if {[regexp {^\s*[0-9]+\s+([0-9.]+)\s+(\S+)\s*$} $line -> cell_area cell]
      && [lsearch -exact $macro_cells $cell] >= 0} {
    set macro_area [expr {$macro_area + $cell_area}]
  }
}

# Cross-check the figures that two reports give
if {abs($area - $results_area) > 0.01 || abs($area - $chip_area) > 0.01} {
  fail "area reports disagree: $area, $results_area, $chip_area"
}
if {abs($slack - $results_slack) > 0.01} {
  fail "slack reports disagree: $slack, $results_slack"
}

# Name the unit that holds an endpoint, and the kind of a path
proc path_unit {name} {
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    return $unit
  }
  if {[string first / $name] >= 0} {
    return "top level"
  }
  return "outputs"
}

proc path_kind {startpoint endpoint} {
  set from [expr {[string first / $startpoint] >= 0 ? "register" : "input"}]
  set to [expr {[string first / $endpoint] >= 0 ? "register" : "output"}]
  return "$from to $to"
}

# Group the endpoints by the unit that holds them
set endpoint_pattern {^Endpoint (.+), slack ([-+0-9.eE]+), from (.+)$}
set endpoint_count 0
set failing_count 0
foreach line [report_lines $rpt(endpoints)] {
  if {![regexp $endpoint_pattern $line -> endpoint end_slack startpoint]} {
    fail "$rpt(endpoints): cannot read '$line'"
  }
  incr endpoint_count
  if {$end_slack < 0} {
    incr failing_count
  }
  set kind [path_kind $startpoint $endpoint]
  foreach group [list [path_unit $endpoint] $kind] {
    if {![info exists group_worst($group)]} {
      set group_worst($group) [list $end_slack $endpoint $startpoint]
      set group_failing($group) 0
      set group_count($group) 0
    }
    incr group_count($group)
    if {$end_slack < 0} {
      incr group_failing($group)
    }
  }
}
if {!$endpoint_count} {
  fail "$rpt(endpoints) lists no endpoint"
}
regexp $endpoint_pattern [lindex [report_lines $rpt(endpoints)] 0] -> - worst_endpoint_slack -
if {abs($worst_endpoint_slack - $slack) > 0.01} {
  fail "$rpt(endpoints) begins at slack $worst_endpoint_slack, not the worst $slack"
}

# Report the worst path of each unit and of each kind of path
set groups [lsort [array names group_worst]]
set channel [open $rpt(units) w]
puts $channel [format "%-22s %10s %9s %9s  %s" \
    "ends in" "worst ps" endpoints failing "endpoint <- startpoint"]
foreach group $groups {
  lassign $group_worst($group) end_slack endpoint startpoint
  puts $channel [format "%-22s %10.1f %9d %9d  %s <- %s" $group $end_slack \
      $group_count($group) $group_failing($group) $endpoint $startpoint]
}
puts $channel ""
close $channel
set reported {}
foreach group $groups {
  lassign $group_worst($group) end_slack endpoint startpoint
  if {[lsearch -exact $reported $endpoint] >= 0} {
    continue
  }
  lappend reported $endpoint
  if {[catch {report_checks -to [list $endpoint] >> $rpt(units)} message]} {
    fail "cannot report the worst path of $group: $message"
  }
}

# Print the figures, naming the make call that measured them
set summary [file join $opt(out) summary.txt]
set channel [open $summary w]
foreach line [list \
    "worst setup slack [format %.1f $slack] ps at a clock of $period ps ($opt(target))" \
    "cell area [format %.1f $area] um2, of which macros [format %.1f $macro_area] um2 ($opt(target))" \
    "total negative slack [format %.1f $tns] ps over $failing_count of $endpoint_count endpoints ($opt(target))" \
    "layout-estimate slack [format %.1f $estimate_slack] ps ($opt(target))" \
    "$cells cells, $registers of them registers ($opt(target))" \
    "nets over the slew, capacitance and fan-out limits: $slew_nets, $capacitance_nets, $fanout_nets ($opt(target))" \
    "netlist $netlist"] {
  note $line
  puts $channel $line
}
close $channel
