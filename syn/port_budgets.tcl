foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design -hier $::env(BUDGET_TOP)
read_sdc $::env(BUDGET_SDC)

set period [get_property [get_clocks core_clock] period]
set units $::env(BUDGET_UNITS)
set out_dir $::env(BUDGET_OUT)

# Latest arrival and earliest required time at a leaf pin or port over both edges, empty where
# the pin has none. The netlist has no wires yet, so these are the times of its cells and their
# pin loads alone.
proc pin_arrival {pin} {
  set arrival ""
  foreach edge {rise fall} {
    set time [get_property $pin arrival_max_$edge]
    if {[string is double -strict $time] && abs($time) < 1e6
        && ($arrival eq "" || $time > $arrival)} {
      set arrival $time
    }
  }
  return $arrival
}

proc pin_required {pin} {
  set required ""
  foreach edge {rise fall} {
    set time [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {[string is double -strict $time] && [string is double -strict $slack]
        && abs($slack) < 1e6 && ($required eq "" || $time + $slack < $required)} {
      set required [expr {$time + $slack}]
    }
  }
  return $required
}

# the unit instance that holds a leaf pin, empty for a port or a cell of the router's own
proc owner {name} {
  set parts [split $name /]
  if {[llength $parts] > 2} {
    return [lindex $parts 0]
  }
  return ""
}

# unit instances, with the suffixes of the synthesis variants taken off their modules
set instances {}
set found {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  set module [get_property $cell ref_name]
  regsub {(__[0-9a-f]+|\$v?[0-9]+)+$} $module {} module
  if {$module ni $units} {
    error "instance [get_full_name $cell] of $module is no unit"
  }
  lappend instances $cell $module
  lappend found $module
}
foreach unit $units {
  if {$unit ni $found} {
    error "no instance of unit $unit"
  }
}

# Every unit pin that carries a value from one unit, or a router input, into another unit, or
# to a router output, is timed at its driver and at the loads on the far side. A pin that no
# cell drives, whose driver no timed path reaches (a constant), or whose far loads lead to no
# timed end has nothing to time. A net with two drivers stops the run. The reset keeps the
# router's budget, because its net has no buffer tree before layout.
set shared {}
set open 0
foreach {cell module} $instances {
  set instance [get_full_name $cell]
  foreach pin [get_pins -of_objects $cell] {
    set port [string range [get_full_name $pin] [string length "$instance/"] end]
    if {$port in {clk_i rst_ni rst_no}} {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      incr open
      continue
    }
    set drivers [sta::net_driver_pins $net]
    if {[llength $drivers] == 0} {
      incr open
      continue
    }
    if {[llength $drivers] > 1} {
      lappend shared [get_full_name $pin]
      continue
    }
    set driver [lindex $drivers 0]
    set source [get_full_name $driver]
    set from [owner $source]
    set direction [get_property $pin direction]
    set loads [sta::net_load_pins $net]
    if {$direction eq "output" && $from ne $instance} {
      incr open
      continue
    }
    if {$direction eq "input"} {
      set reads 0
      foreach load $loads {
        if {[owner [get_full_name $load]] eq $instance} {
          set reads 1
          break
        }
      }
      if {$from eq $instance || !$reads} {
        incr open
        continue
      }
    }
    if {![info exists crossing_driver($source)]} {
      set crossing_driver($source) $driver
      set far {}
      foreach load $loads {
        if {[get_property $load is_port] || [owner [get_full_name $load]] ne $from} {
          lappend far $load
        }
      }
      set crossing_loads($source) $far
    }
    lappend crossing_pins($source) $module $port $direction
  }
}

if {[llength $shared] > 0} {
  foreach pin [lrange $shared 0 19] {
    puts "unit pin of several drivers $pin"
  }
  error "[llength $shared] unit pins are on nets of several drivers"
}

# A unit laid out alone spends time at each of its ports on a port buffer, the driving cell or
# load of the constraints and the wire to the edge, which the synthesized router does not have.
# Each unit border that a net crosses gets that allowance as wire delay, so that a path through
# a unit from port to port is granted it at both ends.
set allowance 50
proc borders {pin} {
  if {[get_property $pin is_port] || [owner [get_full_name $pin]] eq ""} {
    return 0
  }
  return 1
}
foreach source [array names crossing_driver] {
  set driver $crossing_driver($source)
  set start [borders $driver]
  foreach load $crossing_loads($source) {
    set count [expr {$start + [borders $load]}]
    if {$count > 0} {
      set_assigned_delay -net -max -from $driver -to $load [expr {$count * $allowance}]
    }
  }
}

report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max

foreach source [array names crossing_driver] {
  set driver $crossing_driver($source)
  set arrival [pin_arrival $driver]
  if {$arrival ne ""} {
    set arrival [expr {$arrival + [borders $driver] * $allowance}]
  }
  set required ""
  set to_port 0
  foreach load $crossing_loads($source) {
    set time [pin_required $load]
    if {$time eq ""} {
      continue
    }
    set time [expr {$time - [borders $load] * $allowance}]
    if {$required eq "" || $time < $required} {
      set required $time
      set to_port [get_property $load is_port]
    }
  }
  if {$arrival eq "" || $required eq ""} {
    incr open [expr {[llength $crossing_pins($source)] / 3}]
    unset crossing_pins($source)
    continue
  }
  set crossing($source) [list $arrival $required [get_property $driver is_port] $to_port]
}

# The copies of a unit are laid out once, so every net at one unit port, in any copy, belongs
# to one group, and so does every net that shares a unit port with a net of the group.
proc group_of {source} {
  global parent
  while {$parent($source) ne $source} {
    set parent($source) $parent($parent($source))
    set source $parent($source)
  }
  return $source
}
foreach source [array names crossing_pins] {
  set parent($source) $source
}
foreach source [array names crossing_pins] {
  foreach {module port direction} $crossing_pins($source) {
    set key [list $module $port]
    if {[info exists net_at($key)]} {
      set parent([group_of $source]) [group_of $net_at($key)]
    } else {
      set net_at($key) $source
    }
  }
}
foreach source [array names crossing_pins] {
  set group [group_of $source]
  lassign $crossing($source) arrival required from_port to_port
  if {![info exists group_arrival($group)]} {
    set group_arrival($group) $arrival
    set group_required($group) $required
    set group_from_port($group) 0
    set group_to_port($group) 0
  }
  set group_arrival($group) [expr {max($group_arrival($group), $arrival)}]
  set group_required($group) [expr {min($group_required($group), $required)}]
  set group_from_port($group) [expr {$group_from_port($group) || $from_port}]
  set group_to_port($group) [expr {$group_to_port($group) || $to_port}]
}

# The pins of one group share one grant, the time by which the drivers must have their values
# valid and from which the loads count, so that the two sides of every crossing path sum to the
# period less the setup uncertainty. The grant lies halfway between the latest arrival and the
# earliest required time of the group, which gives each side half the slack of the worst path,
# a short side as much as a long one, because the port logic and the spread of a unit's clock
# tree cost a unit layout the same time on either. A group that a router input drives takes its
# arrival, and one that reaches a router output its required time, so that the router's own
# port budgets stay whole.
set budgeted 0
set negative 0
foreach group [array names group_arrival] {
  set arrival $group_arrival($group)
  set required $group_required($group)
  if {$group_from_port($group)} {
    set grant($group) $arrival
  } elseif {$group_to_port($group)} {
    set grant($group) $required
  } else {
    set grant($group) [expr {($arrival + $required) / 2.0}]
  }
  if {$grant($group) < 0 || $grant($group) > $period} {
    error "grant of $grant($group) ps after $group is outside the period"
  }
  if {$required < $arrival} {
    puts [format "negative slack in the group of %s: arrival %.1f required %.1f" $group \
      $arrival $required]
    incr negative
  }
}
foreach source [array names crossing_pins] {
  foreach {module port direction} $crossing_pins($source) {
    set key [list $module $port]
    if {$direction eq "input"} {
      set input_grant($key) $grant([group_of $source])
    } else {
      set output_grant($key) $grant([group_of $source])
    }
    incr budgeted
    set unit_budgeted($module) 1
  }
}

# a unit with ports beside its clock and reset that gets no budget at all was not timed
foreach {cell module} $instances {
  if {[info exists unit_budgeted($module)]} {
    continue
  }
  foreach pin [get_pins -of_objects $cell] {
    set port [lindex [split [get_full_name $pin] /] end]
    if {$port ni {clk_i rst_ni rst_no}} {
      error "no port of unit $module was timed"
    }
  }
}

file mkdir $out_dir
foreach unit $units {
  set handle [open [file join $out_dir $unit.tcl] w]
  foreach {name array} {port_arrival input_grant port_required output_grant} {
    puts $handle "set $name {"
    foreach key [lsort -dictionary [array names $array [list $unit *]]] {
      puts $handle [format "  {%s} %.1f" [lindex $key 1] [set ${array}($key)]]
    }
    puts $handle "}"
  }
  close $handle
}
puts "unit pins budgeted $budgeted in [array size group_arrival] groups, open or constant $open, groups with negative slack $negative"
