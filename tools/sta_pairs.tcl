# =============================================================================
# sta_pairs.tcl : worst path between every pair of boxes of a netlist
# =============================================================================

# Writes to pairs_file one line per pair of nodes that a path joins, with the
# worst slack of pairs_bound (max or min), the start and end pin and the
# boxes that the path passes through its arcs from port to port. A node is a
# box (a cell of a stub or a timing model), the ports of the netlist, or the
# logic of the netlist itself (its own registers and macros). The caller sets
# pairs_file, pairs_bound and macro_cells.

# =============================================================================
# Nodes
# =============================================================================
proc box_cell {cell} {
  global macro_cells
  set name [sta::LibertyCell_name $cell]
  return [expr {![string match *_ASAP7_75t_R $name] && $name ni $macro_cells}]
}

proc node_of {pin} {
  global node_cache
  if {[sta::Pin_is_top_level_port $pin]} {
    return ports
  }
  set instance [sta::Pin_instance $pin]
  set name [get_full_name $instance]
  if {[info exists node_cache($name)]} {
    return $node_cache($name)
  }
  set cell [sta::Instance_liberty_cell $instance]
  if {$cell ne "NULL" && $cell ne "" && [box_cell $cell]} {
    set node_cache($name) $name
  } else {
    set node_cache($name) logic
  }
  return $node_cache($name)
}

set boxes {}
set own_registers {}
foreach instance [get_cells -hierarchical *] {
  if {[get_property $instance is_hierarchical]} {
    continue
  }
  set cell [get_property $instance liberty_cell]
  if {[box_cell $cell]} {
    lappend boxes $instance
    set module([get_full_name $instance]) [get_property $cell name]
  }
}
# A clock gate lies on the clock path of every register behind it, so paths
# from it would repeat those of the registers and boxes that it clocks.
foreach instance [all_registers -cells] {
  set cell [get_property $instance liberty_cell]
  if {![box_cell $cell] && ![string match ICG* [get_property $cell name]]} {
    lappend own_registers $instance
  }
}
set module(ports) ports
set module(logic) logic

# =============================================================================
# Worst path of each pair
# =============================================================================
# From each start node, the worst path to every endpoint. Paths come sorted
# by slack, so the first of each pair is its worst. A path that a register
# or box launches starts at its clock pin, so the start named is the output
# after it.
proc scan {from_name from} {
  global pairs_bound worst start_pin end_pin via_boxes
  set ends [find_timing_paths -from $from -path_delay $pairs_bound \
    -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    set to [node_of [$path_end pin]]
    set key "$from_name $to"
    if {[info exists worst($key)]} {
      continue
    }
    set worst($key) [sta::format_time [$path_end slack] 1]
    set path [$path_end path]
    set pins [lreverse [$path pins]]
    set launch [[$path start_path] pin]
    set index [lsearch -exact $pins $launch]
    if {![sta::Pin_is_driver $launch]} {
      incr index
    }
    set start_pin($key) [get_full_name [lindex $pins $index]]
    set end_pin($key) [get_full_name [$path_end pin]]
    set via {}
    foreach pin $pins {
      set node [node_of $pin]
      if {$node ne $from_name && $node ne $to && $node ni {ports logic} && $node ni $via} {
        lappend via $node
      }
    }
    set via_boxes($key) $via
  }
}

foreach box $boxes {
  scan [get_full_name $box] $box
}
scan ports [all_inputs -no_clocks]
if {[llength $own_registers] > 0} {
  scan logic $own_registers
}

# =============================================================================
# File
# =============================================================================
set channel [open $pairs_file w]
puts $channel "slack from to from_module to_module from_pin to_pin via"
foreach key [lsort [array names worst]] {
  lassign $key from to
  set via [expr {$via_boxes($key) eq {} ? "-" : [join $via_boxes($key) ,]}]
  puts $channel [list $worst($key) $from $to $module($from) $module($to) $start_pin($key) $end_pin($key) $via]
}
close $channel
puts "pairs [array size worst] boxes [llength $boxes]"
