# =============================================================================
# sta_budget.tcl : port budgets on the pins of boxes without a model
# =============================================================================

# A box of budget_cells has pins but no arcs. Its own run gave the outside
# of each port budget_share of the period, so here its inputs are due, and
# its outputs valid, at the rest of the period, and the logic on this side of
# the box gets just that share.
set budget_clock  [lindex [all_clocks] 0]
set budget_period [get_property $budget_clock period]
set budget_delay  [expr {(1.0 - $budget_share) * $budget_period}]
set budget_pins   0

foreach instance [get_cells -hierarchical *] {
  if {[get_property $instance is_hierarchical]
      || [get_property $instance ref_name] ni $budget_cells} {
    continue
  }
  foreach pin [get_pins -of_objects $instance] {
    if {[get_property $pin lib_pin_name] in $budget_skip} {
      continue
    }
    if {[get_property $pin direction] eq "input"} {
      set_output_delay -clock $budget_clock -max $budget_delay $pin
      set_output_delay -clock $budget_clock -min 0.0 $pin
    } else {
      set_input_delay -clock $budget_clock -max $budget_delay $pin
      set_input_delay -clock $budget_clock -min 0.0 $pin
    }
    incr budget_pins
  }
}

puts "figure budget_pins $budget_pins"
