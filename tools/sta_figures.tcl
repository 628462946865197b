# =============================================================================
# sta_figures.tcl : cells, registers and macros of a linked netlist
# =============================================================================

# Standard cells count as logic. Cells named in macro_cells are RAM macros,
# and any other cell is the timing model of a unit synthesized apart.
set figure(cells)      0
set figure(registers)  0
set figure(logic_area) 0.0
set figure(macros)     0
set figure(macro_area) 0.0
set figure(boxes)      0

proc cell_kind {cell} {
  global macro_cells
  set name [get_property $cell name]
  if {[string match *_ASAP7_75t_R $name]} {
    return logic
  } elseif {$name in $macro_cells} {
    return macro
  }
  return box
}

foreach instance [get_cells -hierarchical *] {
  if {[get_property $instance is_hierarchical]} {
    continue
  }
  set cell [get_property $instance liberty_cell]
  switch [cell_kind $cell] {
    logic {
      incr figure(cells)
      set figure(logic_area) [expr {$figure(logic_area) + [get_property $cell area]}]
    }
    macro {
      incr figure(macros)
      set figure(macro_area) [expr {$figure(macro_area) + [get_property $cell area]}]
    }
    box {
      incr figure(boxes)
      set name [get_property $cell name]
      if {[info exists box_count($name)]} {
        incr box_count($name)
      } else {
        set box_count($name) 1
      }
    }
  }
}

# Macros and boxes are clocked too, but only standard cells count as registers.
foreach instance [all_registers -cells] {
  if {[cell_kind [get_property $instance liberty_cell]] eq "logic"} {
    incr figure(registers)
  }
}

foreach key {cells registers logic_area macros macro_area boxes} {
  if {$key in {logic_area macro_area}} {
    puts [format "figure %s %.1f" $key $figure($key)]
  } else {
    puts "figure $key $figure($key)"
  }
}

# Instances of each box cell, timing models and stubs alike
foreach name [lsort [array names box_count]] {
  puts "figure box $name $box_count($name)"
}
