# Times at the unit borders

proc fail {message} {
  puts "budgets: FAIL: $message"
  exit 1
}

foreach name {BORDER_NETLIST BORDER_LIBS BORDER_SDC BORDER_TOP BORDER_MODULES BORDER_ALLOWANCE BORDER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    fail "$name is not set"
  }
}

# Read the slow corner and the netlist with the unit borders kept
foreach library $::env(BORDER_LIBS) {
  read_liberty $library
}
read_verilog $::env(BORDER_NETLIST)
link_design -hier $::env(BORDER_TOP)
read_sdc $::env(BORDER_SDC)
puts "budgets: timing $::env(BORDER_NETLIST)"

# Tell the module of a kept instance, which may be written as a variant
proc unit_of {cell modules} {
  set reference [get_property $cell ref_name]
  foreach module $modules {
    if {[regexp "^[string map {$ \\$} $module](\\$\[0-9\]+|__\[0-9a-f\]+)*\$" $reference]} {
      return $module
    }
  }
  return ""
}

# Return a time, or - where the pin is not timed
proc pin_time {pin property} {
  set value [get_property $pin $property]
  if {$value eq "" || ![string is double -strict $value] || abs($value) > 1e20} {
    return -
  }
  return [format %.1f $value]
}

# Time a border net at the cell that drives it. The required time of a module
# pin covers only the loads inside that module, and the driver's covers all.
array set net_times {}
proc net_times {pin net} {
  global net_times
  if {[info exists net_times($net)]} {
    return $net_times($net)
  }
  set times [list - - 0]
  foreach driver [get_fanin -to $pin -pin_levels 1] {
    if {![get_property $driver is_hierarchical] && [get_property $driver direction] eq "output"} {
      set times [list [pin_time $driver arrival_max] [pin_time $driver required_max] \
        [expr {[owner $driver] ne ""}]]
      break
    }
  }
  set net_times($net) $times
  return $times
}

# Name a pin's net, and the direction of a port of the top on it
proc net_of {pin} {
  set net [$pin net]
  if {$net eq "NULL" || $net eq ""} {
    return [list - -]
  }
  set ports [get_ports -quiet -of_objects $net]
  if {![llength $ports]} {
    return [list [get_full_name $net] -]
  }
  return [list [get_full_name $net] [get_property [lindex $ports 0] direction]]
}

# Find the kept instances
set units {}
foreach cell [get_cells -quiet -filter "is_hierarchical == 1" *] {
  set module [unit_of $cell $::env(BORDER_MODULES)]
  if {$module ne ""} {
    lappend units $cell $module
    set unit_name([get_full_name $cell]) $module
  }
}
if {![llength $units]} {
  fail "no instance of $::env(BORDER_MODULES) in $::env(BORDER_NETLIST)"
}

# Name the kept instance that holds a cell pin, or none for the glue
proc owner {pin} {
  global unit_name
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash > 0 && [info exists unit_name([string range $name 0 [expr {$slash - 1}]])]} {
    return [string range $name 0 [expr {$slash - 1}]]
  }
  return ""
}

# Add the allowance of a port buffer and its wire to every wire that leaves or
# enters a kept instance, so that each port on a path takes its share. Loads
# are found from the module pin, because a driver's fanout stays inside its
# own instance.
set allowance $::env(BORDER_ALLOWANCE)
set annotated 0
set off_wire 0
foreach {cell module} $units {
  set instance [get_full_name $cell]
  foreach pin [get_pins -quiet -of_objects $cell] {
    if {[get_property $pin is_clock]} {
      continue
    }
    set driver ""
    foreach candidate [get_fanin -to $pin -pin_levels 1] {
      if {![get_property $candidate is_hierarchical] && [get_property $candidate direction] eq "output"} {
        set driver $candidate
        break
      }
    }
    if {$driver eq ""} {
      continue
    }
    set from [owner $driver]
    foreach load [get_fanout -from $pin -pin_levels 1] {
      if {[get_property $load is_hierarchical] || [get_property $load direction] ne "input"} {
        continue
      }
      set to [owner $load]
      if {$to eq $from} {
        continue
      }
      set key "[get_full_name $driver] [get_full_name $load]"
      if {[info exists done($key)]} {
        continue
      }
      set done($key) 1
      # A load that the driver reaches only through a cell is not on its wire
      set ports [expr {($from ne "") + ($to ne "")}]
      if {[catch {set_assigned_delay -net -max -from $driver -to $load [expr {$ports * $allowance}]}]} {
        incr off_wire
        continue
      }
      incr annotated
    }
  }
}
puts "budgets: $annotated border wires take $allowance ps for each port they pass, $off_wire loads not on the driver's wire"

# Write one line per pin of every kept instance
set channel [open $::env(BORDER_OUT) w]
puts $channel "# module instance pin direction arrival required net top driven_by_unit"
set instances 0
set pins 0
foreach {cell module} $units {
  incr instances
  set instance [get_full_name $cell]
  foreach pin [get_pins -quiet -of_objects $cell] {
    if {[get_property $pin is_clock]} {
      continue
    }
    set name [string range [get_full_name $pin] [expr {[string length $instance] + 1}] end]
    lassign [net_of $pin] net top
    lassign [net_times $pin $net] arrival required from_unit
    puts $channel [format "%s %s %s %s %s %s %s %s %d" $module $instance $name \
      [get_property $pin direction] $arrival $required $net $top $from_unit]
    incr pins
  }
}
close $channel
puts "budgets: wrote $pins pins of $instances instances to $::env(BORDER_OUT)"
