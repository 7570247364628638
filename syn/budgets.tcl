foreach lib $env(LIBS) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design cv_top
read_sdc $env(SDC)
# The reset nets are unbuffered before placement, so the paths through the reset controller's
# rst_por_no and rst_sys_no are left out here as in the data-path report, and every port on
# those nets keeps the default budget. The port gate (rst_gate_no) and the controller's other
# outputs are timed like any port between units.
set reset_pins [get_pins -quiet {u_reset_ctrl/rst_por_no u_reset_ctrl/rst_sys_no}]
if {[llength $reset_pins] != 2} {
  puts "budgets: rst_por_no and rst_sys_no of u_reset_ctrl not found"
  exit 1
}
set_false_path -through $reset_pins

set span [expr {$clk_period - $uncertainty}]
set rounding 0.1

# REGIONS
# A leaf cell belongs to the laid-out unit or part that holds it, to the own logic of a split
# unit, or to cv_top itself.
array set laid_out {}
foreach path $env(INSTANCES) {
  set laid_out($path) [string map {/ .} $path]
}
array set split_unit {}
foreach path $env(SPLIT) {
  set split_unit($path) 1
}
array set region_memo {}

proc instance_region {instance} {
  global laid_out split_unit region_memo
  if {$instance eq "NULL"} {
    return top
  }
  set name [get_full_name $instance]
  if {[info exists region_memo($name)]} {
    return $region_memo($name)
  }
  if {$name eq ""} {
    set region top
  } elseif {[info exists laid_out($name)]} {
    set region $name
  } elseif {[info exists split_unit($name)]} {
    set region "own:$name"
  } else {
    set region [instance_region [$instance parent]]
  }
  set region_memo($name) $region
  return $region
}

proc pin_region {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  return [instance_region [[$pin instance] parent]]
}

proc is_laid_out {region} {
  return [expr {$region ni {top port} && ![string match own:* $region]}]
}

# Fixed delay of a connection from one region to another. A connection from a unit back into
# the same unit leaves it through an output port and comes back through an input port.
proc allowance {from to} {
  global port_buffer unit_wire
  if {$from eq $to && [is_laid_out $from]} {
    return [expr {2 * $port_buffer + $unit_wire}]
  }
  if {$from eq $to} {
    return 0.0
  }
  set value 0.0
  if {[is_laid_out $from]} {
    set value [expr {$value + $port_buffer}]
  }
  if {[is_laid_out $to]} {
    set value [expr {$value + $port_buffer}]
  }
  if {$from ne "port" && $to ne "port"} {
    set value [expr {$value + $unit_wire}]
  }
  return $value
}

# Driver and leaf loads of the flat net on a pin
proc net_ends {pin} {
  set driver {}
  set loads {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_top_level_port]} {
      if {[get_property $other direction] eq "input"} {
        set driver $other
      } else {
        lappend loads $other
      }
    } elseif {[$other is_leaf]} {
      if {[$other is_driver]} {
        set driver $other
      } elseif {[$other is_load]} {
        lappend loads $other
      }
    }
  }
  $iterator finish
  return [list $driver $loads]
}

# Value of a net that the whole netlist holds constant, or nothing
proc constant_value {driver loads} {
  foreach pin [concat $driver $loads] {
    set value [sta::pin_sim_logic_value $pin]
    if {$value in {0 1}} {
      return $value
    }
  }
  if {$driver ne {}} {
    switch -glob [get_property [$driver instance] ref_name] {
      TIEHI* {return 1}
      TIELO* {return 0}
    }
  }
  return {}
}

# Leaf drivers of the reset nets
array set reset_drivers {}
foreach pin $reset_pins {
  set driver [lindex [net_ends $pin] 0]
  if {$driver eq {}} {
    puts "budgets: no driver found for [get_full_name $pin]"
    exit 1
  }
  set reset_drivers([get_full_name $driver]) 1
}

# PORTS
# Every port of a laid-out unit or part is a block port, a clock, a port with a timed path
# between units, or one that keeps the default budget for a listed reason. A port that fits
# none of these stops make budgets. An input that the unit drives itself is timed only where
# the net leaves the unit through one of its own outputs and comes back (the register file's
# own event slots return through the ranked events), and that output then also takes the
# loads inside the unit.
set ports {}
set unplaced {}
array set tied {}
foreach path [lsort [array names laid_out]] {
  set cell [get_cells -quiet [string map {[ \\[ ] \\]} $path]]
  if {[llength $cell] != 1} {
    lappend unplaced "$laid_out($path) (not a module of its own in the netlist)"
    continue
  }
  set module [lindex [split [get_property $cell ref_name] "\$"] 0]
  set unit_pins {}
  array unset leaves_by
  array set leaves_by {}
  set iterator [$cell pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    set name [get_property $pin name]
    set direction [get_property $pin direction]
    if {$name eq "clk" || [block_port $module $name]} {
      continue
    }
    lassign [net_ends $pin] driver loads
    lappend unit_pins [list $name $direction $driver $loads]
    if {$driver ne {} && $direction in {input output}} {
      lappend leaves_by($direction,[get_full_name $driver]) $name
    }
  }
  $iterator finish

  foreach entry $unit_pins {
    lassign $entry name direction driver loads
    set inside {}
    set outside {}
    foreach load $loads {
      if {[pin_region $load] eq $path} {
        lappend inside $load
      } else {
        lappend outside $load
      }
    }
    set source_region [expr {$driver eq {} ? {} : [pin_region $driver]}]
    set loop [expr {$driver ne {} && $source_region eq $path &&
      [info exists leaves_by(input,[get_full_name $driver])] &&
      [info exists leaves_by(output,[get_full_name $driver])]}]
    if {$direction eq "input"} {
      set far $inside
    } elseif {$loop} {
      set far $loads
    } else {
      set far $outside
    }
    if {$direction ni {input output}} {
      set kind "$direction port"
    } elseif {[set value [constant_value $driver $loads]] ne {}} {
      set kind constant
      set tied($laid_out($path),$name) $value
    } elseif {$driver ne {} && [info exists reset_drivers([get_full_name $driver])]} {
      set kind reset
    } elseif {[llength $far] == 0} {
      set kind unloaded
    } elseif {$driver eq {}} {
      set kind undriven
    } elseif {$direction eq "output" && $source_region ne $path} {
      set kind "passed on without a cell"
    } elseif {$direction eq "input" && $source_region eq $path && !$loop} {
      set kind "driven from inside"
    } else {
      set kind timed
    }
    lappend ports [list $laid_out($path) $name $direction $kind $driver $far $path]
  }
}
if {[llength $unplaced] > 0} {
  puts "budgets: [llength $unplaced] laid-out units or parts missing, first [lindex $unplaced 0]"
  exit 1
}

# Latest arrival at a pin and earliest required time there, over both edges
proc arrival {pin} {
  set latest {}
  foreach edge {rise fall} {
    set value [sta::pin_property $pin arrival_max_$edge]
    if {[string is double -strict $value] && abs($value) < 1e6 &&
        ($latest eq {} || $value > $latest)} {
      set latest $value
    }
  }
  return $latest
}

proc required {pin} {
  set earliest {}
  foreach edge {rise fall} {
    set arrival [sta::pin_property $pin arrival_max_$edge]
    set slack [sta::pin_property $pin slack_max_$edge]
    if {[string is double -strict $arrival] && [string is double -strict $slack] &&
        abs($slack) < 1e6 && abs($arrival) < 1e6 &&
        ($earliest eq {} || $arrival + $slack < $earliest)} {
      set earliest [expr {$arrival + $slack}]
    }
  }
  return $earliest
}

# Delay before a port (at its driver) and after it (the longest to any load beyond it). With
# fixed set, the part of the port's own connection on either side of the port is added.
proc port_span {port fixed} {
  global span port_buffer
  lassign $port instance name direction kind driver far path
  set before [arrival $driver]
  if {$before eq {}} {
    return {}
  }
  if {$fixed} {
    if {$direction eq "output"} {
      set before [expr {$before + $port_buffer}]
    } else {
      set before [expr {$before + [allowance [pin_region $driver] $path] - $port_buffer}]
    }
  }
  set after {}
  foreach load $far {
    set required [required $load]
    if {$required eq {}} {
      continue
    }
    set value [expr {$span - $required}]
    if {$fixed} {
      if {$direction eq "output"} {
        set value [expr {$value + [allowance $path [pin_region $load]] - $port_buffer}]
      } else {
        set value [expr {$value + $port_buffer}]
      }
    }
    if {$after eq {} || $value > $after} {
      set after $value
    }
  }
  if {$after eq {}} {
    return {}
  }
  return [list $before $after]
}

# Library cells with a clock: flops, latches, clock gates and RAM macros
set sequential {}
set combinational {}
foreach cell [get_lib_cells */*] {
  set clocked 0
  foreach arcs [$cell timing_arc_sets] {
    if {[string match "*edge*" [$arcs role]] || [string match "*setup*" [$arcs role]]} {
      set clocked 1
      break
    }
  }
  if {$clocked} {
    lappend sequential $cell
  } else {
    lappend combinational $cell
  }
}

# LOGIC DELAYS
# Combinational cells only: flops launch at the edge, setup is left out, and block ports count
# from the edge.
set_timing_derate -cell_delay -late 0.0 $sequential
set_timing_derate -cell_check -late 0.0
set_input_delay -max 0 -clock clk [all_inputs -no_clocks]
set_output_delay -max 0 -clock clk [all_outputs]
report_worst_slack -max
sta::find_requireds
# A port whose loads reach no flop or port, such as bits of a kept voter whose output the unit
# never reads, keeps the default budget as unused.
array set logic {}
set untimed {}
set index -1
foreach port $ports {
  incr index
  lassign $port instance name direction kind driver far
  if {$kind ne "timed"} {
    continue
  }
  set key "$instance,$name"
  set logic($key) [port_span $port 0]
  if {$logic($key) ne {}} {
    continue
  }
  set reached 0
  foreach load $far {
    if {[required $load] ne {}} {
      set reached 1
      break
    }
  }
  if {[arrival $driver] ne {} && !$reached} {
    lset ports $index 3 unused
  } else {
    lappend untimed $key
  }
}

# FIXED DELAYS
# Clock to output, setup, block port budgets and the allowance of every connection that leaves
# or enters a region, with the combinational cells taken as free.
unset_timing_derate
set_timing_derate -cell_delay -late 0.0 $combinational
set_input_delay -max $block_max -clock clk [all_inputs -no_clocks]
set_output_delay -max $block_max -clock clk [all_outputs]
set connections 0
foreach port $ports {
  lassign $port instance name direction kind driver far
  if {$kind ne "timed" || $direction ne "output"} {
    continue
  }
  set from [pin_region $driver]
  foreach load $far {
    set value [allowance $from [pin_region $load]]
    if {$value > 0} {
      set_assigned_delay -net -from $driver -to $load $value
      incr connections
    }
  }
}
# Connections into a laid-out unit from a block port or from own logic have no output port
foreach port $ports {
  lassign $port instance name direction kind driver far
  if {$kind ne "timed" || $direction ne "input" || [is_laid_out [pin_region $driver]]} {
    continue
  }
  set from [pin_region $driver]
  foreach load $far {
    set_assigned_delay -net -from $driver -to $load [allowance $from [pin_region $load]]
    incr connections
  }
}
puts "budgets: fixed allowances on $connections connections"
report_worst_slack -max
sta::find_requireds
array set fixed {}
foreach port $ports {
  if {[lindex $port 3] ne "timed"} {
    continue
  }
  set key [join [lrange $port 0 1] ,]
  set fixed($key) [port_span $port 1]
  if {$fixed($key) eq {} && $key ni $untimed} {
    lappend untimed $key
  }
}

# BOUNDARY TIMES
# A port's time lies after the fixed delays before it and before the fixed delays after it, and
# the room left between them is shared in the proportion of the delay before the port to the
# whole delay through it. Both delays only grow along a path, so the times do too, and every
# unit and connection keeps at least its fixed delays: a flop-driven output is due no earlier
# than the flop's clock-to-output delay and a port buffer, a unit that only passes a signal on
# keeps its two port buffers, and each connection its wire. Where the logic before placement
# does not fit in the room, each unit's share is less than its logic delay.
array set boundary {}
set over_period {}
set short {}
foreach port $ports {
  lassign $port instance name direction kind
  set key "$instance,$name"
  if {$kind ne "timed" || $key in $untimed} {
    continue
  }
  lassign $logic($key) logic_before logic_after
  lassign $fixed($key) fixed_before fixed_after
  set room [expr {$span - $fixed_before - $fixed_after}]
  if {$room < 0} {
    lappend over_period [list $key [expr {-$room}]]
    continue
  }
  set before [expr {$logic_before + $fixed_before}]
  set whole [expr {$before + $logic_after + $fixed_after}]
  set boundary($key) [expr {$fixed_before + $room * $before / $whole}]
  if {$logic_before + $logic_after > $room} {
    lappend short [list $key [expr {$logic_before + $logic_after - $room}]]
  }
}

proc worst_list {entries} {
  set sorted [lsort -real -decreasing -index 1 $entries]
  return [join [lmap entry [lrange $sorted 0 9] {format "%s %.1f ps" {*}$entry}] "\n  "]
}

set failed 0
if {[llength $untimed] > 0} {
  puts "budgets: [llength $untimed] ports with a driver and loads but no timed path, first:"
  puts "  [join [lrange [lsort $untimed] 0 9] "\n  "]"
  set failed 1
}
set odd {}
foreach port $ports {
  lassign $port instance name direction kind
  if {$kind ni {timed constant reset unloaded unused}} {
    lappend odd "$instance,$name ($kind)"
  }
}
if {[llength $odd] > 0} {
  puts "budgets: [llength $odd] ports with no entry and no listed default, first:"
  puts "  [join [lrange $odd 0 9] "\n  "]"
  set failed 1
}
if {[llength $over_period] > 0} {
  puts "budgets: the fixed delays alone exceed the period through [llength $over_period] ports,\
    worst by:\n  [worst_list $over_period]"
  set failed 1
}
if {[llength $short] > 0} {
  puts "budgets: [llength $short] ports lie on paths whose logic before placement does not fit\
    beside the fixed delays, so their units get less than that logic; worst by:\n  [worst_list $short]"
}

# PORT FILE
set out [open $env(BUDGETS) w]
puts $out "# Port budgets of the units and parts, generated by syn/budgets.tcl (make budgets) from the"
puts $out "# timing of the whole 64 KiB netlist. Each boundary time is in ps after the clock edge, by"
puts $out "# instance and port. Each default lists a port that keeps the default budget, and why, and"
puts $out "# each tied value the value of a constant port in the whole netlist."
foreach key [lsort [array names boundary]] {
  puts $out [format "set {boundary(%s)} %.1f" $key $boundary($key)]
}
array set reasons {}
foreach port $ports {
  lassign $port instance name direction kind
  if {$kind in {constant reset unloaded unused}} {
    puts $out "set {default_port($instance,$name)} $kind"
    incr reasons($kind)
  }
}
foreach key [lsort [array names tied]] {
  puts $out "set {tied_value($key)} $tied($key)"
}
close $out
puts "budgets: [array size boundary] boundary times, defaults [array get reasons]"

# CHECK
# The file is read back and the netlist timed again with every combinational cell free. A
# signal enters each input at its boundary time plus the port buffer and must leave the driver
# of each output by its time less the port buffer. Each connection from an output to an input
# must leave the wire its allowance, and a load outside the units takes the sender's time plus
# the allowance up to it. A later arrival, a short wire or a negative slack at a flop or block
# port means that the budgets along some path add up to more than the period less the
# uncertainty, with every fixed delay kept. Times are written to 0.1 ps, so each comparison
# allows that much.
array unset boundary
source $env(BUDGETS)
array set starts {}
array set dues {}
array set passing {}
array set default_starts {}
array set idle_loads {}
foreach port $ports {
  lassign $port instance name direction kind driver far
  set key "$instance,$name"
  if {$direction ne "input"} {
    continue
  }
  if {[info exists boundary($key)]} {
    foreach load $far {
      set starts([get_full_name $load]) [list $load [expr {$boundary($key) + $port_buffer}] $key]
    }
  } elseif {$kind eq "unused"} {
    foreach load $far {
      set idle_loads([get_full_name $load]) 1
    }
  } elseif {$kind in {constant reset unloaded}} {
    foreach load $far {
      set default_starts([get_full_name $load]) [expr {$unit_max + $port_buffer}]
    }
  }
}
# A load behind an input that keeps the default budget is held to the default start time,
# which its unit takes for that input. A load behind an unused input starts no timed path in
# its unit, so no time is asked of the sender there, and these loads are counted apart.
set late {}
set unbudgeted {}
set idle 0
foreach port $ports {
  lassign $port instance name direction kind driver far path
  set key "$instance,$name"
  if {![info exists boundary($key)] || $direction ne "output"} {
    continue
  }
  set due [expr {$boundary($key) - $port_buffer}]
  set point [get_full_name $driver]
  if {![info exists dues($point)] || $due < [lindex $dues($point) 1]} {
    set dues($point) [list $driver $due $key]
  }
  foreach load $far {
    set region [pin_region $load]
    set arrives [expr {$due + [allowance $path $region]}]
    set point [get_full_name $load]
    if {$region eq "port"} {
      set limit [expr {$span - $block_max}]
    } elseif {[is_laid_out $region] && [info exists starts($point)]} {
      set limit [lindex $starts($point) 1]
    } elseif {[is_laid_out $region] && [info exists default_starts($point)]} {
      set limit $default_starts($point)
    } elseif {[is_laid_out $region] && [info exists idle_loads($point)]} {
      incr idle
      continue
    } elseif {[is_laid_out $region]} {
      lappend unbudgeted "$key to $point"
      continue
    } else {
      if {![info exists passing($point)] || $arrives > [lindex $passing($point) 1]} {
        set passing($point) [list $load $arrives $key]
      }
      continue
    }
    if {$arrives > $limit + $rounding} {
      lappend late [list "$key to $point" [expr {$arrives - $limit}]]
    }
  }
}
foreach list {starts passing} {
  foreach point [array names $list] {
    lassign [set ${list}($point)] pin value
    set_input_delay -max $value -clock clk $pin
  }
}
report_worst_slack -max
sta::find_requireds
foreach point [concat [array names starts] [array names dues]] {
  lassign [expr {[info exists starts($point)] ? $starts($point) : $dues($point)}] pin value key
  set at [arrival $pin]
  if {$at ne {} && $at > $value + $rounding} {
    lappend late [list "$key at $point" [expr {$at - $value}]]
  }
}
set worst [expr {[sta::worst_slack_cmd max] * 1e12}]
puts [format "budgets: %d inputs, %d outputs and %d loads outside the units checked, %d late,\
  worst endpoint slack %.1f ps, %d connections into unused inputs not timed" [array size starts] \
  [array size dues] [array size passing] [llength $late] $worst $idle]
if {[llength $unbudgeted] > 0} {
  puts "budgets: [llength $unbudgeted] loads in a unit behind no input port of it, first:"
  puts "  [join [lrange [lsort $unbudgeted] 0 9] "\n  "]"
  set failed 1
}
if {[llength $late] > 0} {
  puts "budgets: budgets along a path add up to more than the period at [llength $late] points,\
    worst by:\n  [worst_list $late]"
  set failed 1
}
if {$worst < -$rounding} {
  report_checks -path_delay max -format full -digits 1
  puts "budgets: budgets along a path into a flop or block port add up to more than the period"
  set failed 1
}
if {$failed} {
  exit 1
}
