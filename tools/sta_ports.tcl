# =============================================================================
# sta_ports.tcl : port times of a netlist for the stubs of its parents
# =============================================================================

# Writes one line per port bit to ports_file: the bit, its direction, its kind
# and two times in ps from the rising clock edge. An output gives its latest
# and earliest arrival, an input its setup and hold required times. Ports on
# a path from an input port to an output port are of kind through, because
# the arrival at such an output counts from the input delay of the unit
# constraints rather than from the clock. The parent keeps the port budgets
# for them, and for open ports, which have no path inside the netlist. The
# script changes the port delays, so it runs last.

# =============================================================================
# Reports
# =============================================================================
# Lines of report_arrival and report_required read "(clock ^) r min:max f
# min:max". Only the rising edge of the clock is taken, and a missing time
# reads "---".
proc edge_times {command pin} {
  sta::redirect_string_begin
  $command $pin
  set text [sta::redirect_string_end]
  set times {}
  foreach line [split $text "\n"] {
    if {![regexp {^\s*\(\S+ \^\)\s+r\s+(\S+):(\S+)\s+f\s+(\S+):(\S+)\s*$} $line -> rise_min rise_max fall_min fall_max]} {
      continue
    }
    foreach {low high} [list $rise_min $rise_max $fall_min $fall_max] {
      if {[string is double -strict $low] && [string is double -strict $high]} {
        lappend times [list $low $high]
      }
    }
  }
  return $times
}

proc connected {port} {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq ""} {
    return 1
  }
  return [expr {[llength [get_pins -quiet -of_objects $net]] > 0}]
}

# =============================================================================
# Ports
# =============================================================================
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set inputs  {}
set outputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ni $clock_ports} {
    lappend inputs $port
  }
}
foreach port [all_outputs] {
  lappend outputs $port
}

# Times under the constraints as read
foreach port $outputs {
  set name [get_full_name $port]
  set times [edge_times report_arrival $port]
  if {[llength $times] == 0} {
    set line($name) "output open - -"
    continue
  }
  set early Inf
  set late -Inf
  foreach pair $times {
    set early [expr {min($early, [lindex $pair 0])}]
    set late  [expr {max($late, [lindex $pair 1])}]
  }
  set line($name) [format "output measured %.1f %.1f" $late $early]
}
foreach port $inputs {
  set name [get_full_name $port]
  set times [edge_times report_required $port]
  if {![connected $port] || [llength $times] == 0} {
    set line($name) "input open - -"
    continue
  }
  set setup Inf
  set hold -Inf
  foreach pair $times {
    set hold  [expr {max($hold, [lindex $pair 0])}]
    set setup [expr {min($setup, [lindex $pair 1])}]
  }
  if {$setup <= 0.0} {
    set line($name) "input open - -"
    continue
  }
  set line($name) [format "input measured %.1f %.1f" $setup $hold]
}

# Through paths. With ten periods of input delay an output that an input
# reaches arrives after nine periods, and with ten periods of output delay an
# input that reaches an output is required before minus eight periods.
set clock_period [get_property [lindex [all_clocks] 0] period]
set far [expr {10.0 * $clock_period}]
set clock_name [get_name [lindex [all_clocks] 0]]
set through 0

set_input_delay -clock $clock_name -max $far $inputs
foreach port $outputs {
  set name [get_full_name $port]
  foreach pair [edge_times report_arrival $port] {
    if {[lindex $pair 1] > 9.0 * $clock_period} {
      set line($name) "output through - -"
      incr through
      break
    }
  }
}

set_input_delay -clock $clock_name -max 0.0 $inputs
set_output_delay -clock $clock_name -max $far $outputs
foreach port $inputs {
  set name [get_full_name $port]
  foreach pair [edge_times report_required $port] {
    if {[lindex $pair 1] < -8.0 * $clock_period} {
      set line($name) "input through - -"
      incr through
      break
    }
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
