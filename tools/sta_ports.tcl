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

proc connected {port} {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq ""} {
    return 1
  }
  return [expr {[llength [get_pins -quiet -of_objects $net]] > 0}]
}

# A slack that OpenSTA cannot give reads INF.
proc slack {port bound} {
  set value [get_property $port slack_$bound]
  if {![string is double -strict $value] || abs($value) > 1e20} {
    return {}
  }
  return $value
}

# =============================================================================
# Times
# =============================================================================
# With delays of 0 at every port, the setup slack of an input is its setup
# required time and its hold slack the negative of its hold required time.
# The setup slack of an output is the period less its latest arrival, and
# its hold slack its earliest arrival.
set_input_delay  -clock $clock_name -max 0.0 $inputs
set_input_delay  -clock $clock_name -min 0.0 $inputs
set_output_delay -clock $clock_name -max 0.0 $outputs
set_output_delay -clock $clock_name -min 0.0 $outputs

foreach port $outputs {
  set name [get_full_name $port]
  set late [slack $port max]
  set early [slack $port min]
  if {$late eq {} || $early eq {}} {
    set line($name) "output open - -"
  } else {
    set line($name) [format "output measured %.1f %.1f" [expr {$clock_period - $late}] $early]
  }
}
foreach port $inputs {
  set name [get_full_name $port]
  set setup [slack $port max]
  set hold [slack $port min]
  if {![connected $port] || $setup eq {} || $hold eq {} || $setup <= 0.0} {
    set line($name) "input open - -"
  } else {
    set line($name) [format "input measured %.1f %.1f" $setup [expr {-$hold}]]
  }
}

# Through paths. With ten periods of input delay an output that an input
# reaches misses by more than eight periods, and so does an input that
# reaches an output with ten periods of output delay.
set through 0
set_input_delay -clock $clock_name -max $far $inputs
foreach port $outputs {
  set value [slack $port max]
  if {$value ne {} && $value < -8.0 * $clock_period} {
    set line([get_full_name $port]) "output through - -"
    incr through
  }
}

set_input_delay -clock $clock_name -max 0.0 $inputs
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
