# =============================================================================
# sta_ports.tcl : port times of a netlist for the stubs of its parents
# =============================================================================

# Writes to ports_file one line per port bit with its direction, its kind and
# two times in ps from the rising clock edge. An output of kind measured gives
# its latest and earliest arrival from a register, an input of kind measured
# its setup and hold required times at a register. A port with no register
# on its side is of kind none. Then one line for each output on a path from
# input ports: "<output> path all <max> <min> <bits>", with the longest and
# shortest delay from any input to the output and the input bits in its
# fan-in, separated by commas. Each timing of the whole netlist costs about
# as much as the first, so the script makes two. It sets its own port
# delays, so it runs last.

# =============================================================================
# Ports
# =============================================================================
set clock [lindex [all_clocks] 0]
set clock_name [get_name $clock]
set clock_period [get_property $clock period]
set far [expr {10.0 * $clock_period}]
set limit [expr {8.0 * $clock_period}]

set clock_ports {}
foreach source [get_property $clock sources] {
  lappend clock_ports [get_full_name $source]
}
set inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ni $clock_ports} {
    lappend inputs $port
  }
}
set outputs [all_outputs]

# The limit of the unit constraints on paths from port to port would shift
# the times of those paths. It is overridden by a limit of one period, which
# times them as the clock does under the output delays set here, because
# unset_path_exceptions takes memory in proportion to inputs times outputs.
set_max_delay $clock_period -from $inputs -to $outputs

# A slack that OpenSTA cannot give reads INF.
proc slack {port bound} {
  set value [get_property $port slack_$bound]
  if {![string is double -strict $value] || abs($value) > 1e20} {
    return {}
  }
  return $value
}

proc delays {ports max min} {
  global clock_name
  set_input_delay -clock $clock_name -max $max $ports
  set_input_delay -clock $clock_name -min $min $ports
}

proc output_delays {ports max min} {
  global clock_name
  set_output_delay -clock $clock_name -max $max $ports
  set_output_delay -clock $clock_name -min $min $ports
}

# =============================================================================
# Delays from port to port
# =============================================================================
# Inputs arrive ten periods late for setup and ten periods early for hold. An
# output that an input reaches then arrives later than eight periods and
# earlier than minus eight, and the rest is the delay from the inputs.
delays $inputs $far -$far
output_delays $outputs 0.0 0.0
set through_outputs {}
foreach port $outputs {
  set late [slack $port max]
  set early [slack $port min]
  if {$late eq {} || $early eq {}} {
    continue
  }
  set late [expr {$clock_period - $late - $far}]
  set early [expr {$early + $far}]
  if {$late >= 0.0 && $late < $limit && $early >= 0.0 && $early < $limit} {
    lappend through_outputs $port
    set delay([get_full_name $port]) [list $late $early]
  }
}

# =============================================================================
# Register times
# =============================================================================
# Every port delay is set so that paths from port to port never bind: inputs
# arrive ten periods early for setup and ten periods late for hold, and
# outputs are due ten periods late for setup and ten periods early for hold.
# What is left at each port is its register side alone. An output reached by
# inputs only keeps arrivals beyond eight periods, and so does an input that
# reaches outputs only.
delays $inputs -$far $far
output_delays $outputs -$far $far

set registered 0
foreach port $outputs {
  set name [get_full_name $port]
  set late [slack $port max]
  set early [slack $port min]
  if {$late eq {} || $early eq {}} {
    set line($name) "output none - -"
    continue
  }
  set late [expr {$clock_period + $far - $late}]
  set early [expr {$early - $far}]
  if {abs($late) > $limit || abs($early) > $limit} {
    set line($name) "output none - -"
  } else {
    set line($name) [format "output measured %.1f %.1f" $late $early]
    incr registered
  }
}
foreach port $inputs {
  set name [get_full_name $port]
  set setup [slack $port max]
  set hold [slack $port min]
  if {$setup eq {} || $hold eq {}} {
    set line($name) "input none - -"
    continue
  }
  set setup [expr {$setup - $far}]
  set hold [expr {$far - $hold}]
  if {abs($setup) > $limit || abs($hold) > $limit || $setup <= 0.0} {
    set line($name) "input none - -"
  } else {
    set line($name) [format "input measured %.1f %.1f" $setup $hold]
    incr registered
  }
}

# Worst slacks inside the netlist, from register to register, which the
# parent does not see
foreach bound {max min} {
  set inner($bound) [sta::format_time [sta::worst_slack_cmd $bound] 1]
}
puts "inner worst slack max $inner(max)"
puts "inner worst slack min $inner(min)"

# =============================================================================
# Input bits of each path from port to port
# =============================================================================
foreach port $inputs {
  set is_input([get_full_name $port]) 1
}
set paths {}
foreach port $through_outputs {
  set name [get_full_name $port]
  set sources {}
  foreach start [get_fanin -to $port -startpoints_only -flat] {
    set start_name [get_full_name $start]
    if {[info exists is_input($start_name)]} {
      lappend sources $start_name
      set through_input($start_name) 1
    }
  }
  if {[llength $sources] > 0} {
    lassign $delay($name) late early
    lappend paths [format "%s path all %.1f %.1f %s" $name $late $early [join [lsort -dictionary $sources] ,]]
  }
}

# =============================================================================
# File
# =============================================================================
set channel [open $ports_file w]
foreach name [lsort -dictionary [array names line]] {
  puts $channel "$name $line($name)"
}
foreach entry $paths {
  puts $channel $entry
}
close $channel
puts "ports [array size line] registered $registered through_inputs [array size through_input]\
  through_outputs [llength $through_outputs] paths [llength $paths]"
