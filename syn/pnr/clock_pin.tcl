# =============================================================================
# clock_pin.tcl : clock pin halfway along a long die edge
# =============================================================================

set die    [[ord::get_db_block] getDieArea]
set x_low  [ord::dbu_to_microns [$die xMin]]
set x_high [ord::dbu_to_microns [$die xMax]]
set y_low  [ord::dbu_to_microns [$die yMin]]
set y_high [ord::dbu_to_microns [$die yMax]]
set band   10.0

if {$y_high - $y_low >= $x_high - $x_low} {
  set middle [expr {($y_low + $y_high) / 2.0}]
  set edge   left
} else {
  set middle [expr {($x_low + $x_high) / 2.0}]
  set edge   bottom
}

set region [format {%s:%.3f-%.3f} $edge [expr {$middle - $band}] [expr {$middle + $band}]]
puts "clock pin i_clk in $region"
set_io_pin_constraint -pin_names i_clk -region $region
