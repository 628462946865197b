# =============================================================================
# sta_ports.tcl : port times of a netlist for the stubs of its parents
# =============================================================================

# Writes one line per port bit to ports_file: the bit, its direction, its kind
# and two times in ps from the rising clock edge. An output gives its latest
# and earliest arrival, an input its setup and hold required times. Ports on
# a path from an input port to an output port are of kind through, because
# the arrival at such an output counts from the delay at the input rather
# than from the clock. The parent keeps the port budgets for them, and for
# open ports, which have no path inside the netlist. The script sets its own
# port delays, so it runs last.

# =============================================================================
# Ports
# =============================================================================
set clock [lindex [all_clocks] 0]
set clock_name [get_name $clock]
set clock_period [get_property $clock period]
set far [expr {10.0 * $clock_period}]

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

# A slack that OpenSTA cannot give reads INF. An input without loads has a
# required time of 0 and counts as open.
proc slack {port bound} {
  set value [get_property $port slack_$bound]
  if {![string is double -strict $value] || abs($value) > 1e20} {
    return {}
  }
  return $value
}

# =============================================================================
# Times and through paths
# =============================================================================
# Outputs first, with ten periods of input delay and none at the outputs. An
# output that an input reaches then misses by more than eight periods. The
# setup slack of any other output is the period less its latest arrival and
# its hold slack its earliest arrival. The setup slack of an input is its
# setup required time less the ten periods, and its hold slack, with a
# minimum delay of 0, the negative of its hold required time.
set_input_delay  -clock $clock_name -max $far $inputs
set_input_delay  -clock $clock_name -min 0.0 $inputs
set_output_delay -clock $clock_name -max 0.0 $outputs
set_output_delay -clock $clock_name -min 0.0 $outputs

set through 0
foreach port $outputs {
  set name [get_full_name $port]
  set late [slack $port max]
  set early [slack $port min]
  if {$late ne {} && $late < -8.0 * $clock_period} {
    set line($name) "output through - -"
    incr through
  } elseif {$late eq {} || $early eq {}} {
    set line($name) "output open - -"
  } else {
    set line($name) [format "output measured %.1f %.1f" [expr {$clock_period - $late}] $early]
  }
}
foreach port $inputs {
  set name [get_full_name $port]
  set setup [slack $port max]
  set hold [slack $port min]
  if {$setup ne {}} {
    set setup [expr {$setup + $far}]
  }
  if {$setup eq {} || $hold eq {} || $setup <= 0.0} {
    set line($name) "input open - -"
  } else {
    set line($name) [format "input measured %.1f %.1f" $setup [expr {-$hold}]]
  }
}

# Then inputs, with ten periods of output delay. An input that reaches an
# output then misses by more than eight periods.
set_input_delay  -clock $clock_name -max 0.0 $inputs
set_output_delay -clock $clock_name -max $far $outputs
foreach port $inputs {
  set value [slack $port max]
  if {$value ne {} && $value < -8.0 * $clock_period} {
    set line([get_full_name $port]) "input through - -"
    incr through
  }
}

# =============================================================================
# File
# =============================================================================
set channel [open $ports_file w]
foreach name [lsort -dictionary [array names line]] {
  puts $channel "$name $line($name)"
}
close $channel
puts "ports [array size line] through $through"
