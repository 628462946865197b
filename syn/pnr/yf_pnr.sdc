# =============================================================================
# yf_pnr.sdc : clock and port constraints of one unit in layout
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
# The period is in picoseconds, the time unit of the ASAP7 libraries.
set clock_period 1739

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# =============================================================================
# Port budgets
# =============================================================================
# The maximum delays are those of yf_unit.sdc. An output leaves 60 percent of
# the period to the unit that it feeds and an input 40 percent to the unit
# that drives it, so the two sides of a port add to one period. The APB
# ports of yf_regs keep 25 percent. A path from port to port is given 20
# percent of the period, because the split leaves it none.
set output_delay  [expr {0.60 * $clock_period}]
set input_delay   [expr {0.40 * $clock_period}]
set apb_delay     [expr {0.25 * $clock_period}]
set through_delay [expr {$input_delay + $output_delay + 0.20 * $clock_period}]

# In the block the register on the far side of a port hangs on the same
# clock tree as the unit's own registers. The minimum delays therefore take
# the latency of that tree at BC, less the skew margin at inputs and plus it
# at outputs, instead of an outside register on the ideal clock edge.
#
# A unit of the table uses the earliest register clock pin of its own tree
# and a margin above its skew, read from the run given below. Any other unit
# takes the tree of yf_regs, which credits a deeper tree less than its own
# latency would.
#
#   yf_regs         make pnr-yf_regs, settings 0fc9c49, routed, skew 12.6 ps
#   yf_rxfrm_words  make pnr-yf_rxfrm_words, settings 6defa3a, clock tree
#                   stage, skew 24.4 ps
#   yf_rxfrm_shift  make pnr-yf_rxfrm_shift, settings af87829, routed, skew
#                   27.3 ps
#   yf_brd_win_stage4  make pnr-yf_brd_win_stage4 on the merge register of
#                   e2c9534, settings 62320f4, routed, skew 43.1 ps
#   yf_egress       the flow of make pnr-yf_egress up to the clock tree
#                   stage, settings e579a5f, skew 30.0 ps
#   yf_gang         make pnr-yf_gang CORE_UTILIZATION=35, settings 62320f4,
#                   routed, skew 169.2 ps
#
# The deskew macros of yf_gang are the earliest sinks of its tree, some 160 ps
# ahead of its registers, so its margin exceeds its latency and its credit is
# negative. It gets more hold cells from this row than from the default.
set tree_bc {
  yf_regs           {47.3  15.0}
  yf_rxfrm_words    {95.0  25.0}
  yf_rxfrm_shift    {111.7 30.0}
  yf_brd_win_stage4 {139.4 45.0}
  yf_egress         {155.3 35.0}
  yf_gang           {129.1 170.0}
}

set tree_unit yf_regs
if {[dict exists $tree_bc $::env(DESIGN_NAME)]} {
  set tree_unit $::env(DESIGN_NAME)
}
lassign [dict get $tree_bc $tree_unit] tree_latency_bc tree_skew_bc
set input_hold  [expr {$tree_latency_bc - $tree_skew_bc}]
set output_hold [expr {-($tree_latency_bc + $tree_skew_bc)}]

set unit_inputs  [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set apb_inputs   [get_ports -quiet {i_apb_*}]
set apb_outputs  [get_ports -quiet {o_apb_*}]

set stream_inputs {}
foreach port $unit_inputs {
  if {![string match {i_apb_*} [get_name $port]]} {
    lappend stream_inputs $port
  }
}
set stream_outputs {}
foreach port $unit_outputs {
  if {![string match {o_apb_*} [get_name $port]]} {
    lappend stream_outputs $port
  }
}

# =============================================================================
# Input and output delays
# =============================================================================
# The APB delays replace the stream delays on their ports.
set_input_delay  -clock core_clk -max $input_delay  $unit_inputs
set_input_delay  -clock core_clk -min $input_hold   $unit_inputs
set_output_delay -clock core_clk -max $output_delay $unit_outputs
set_output_delay -clock core_clk -min $output_hold  $unit_outputs

if {[llength $apb_inputs] > 0} {
  set_input_delay  -clock core_clk -max $apb_delay  $apb_inputs
  set_input_delay  -clock core_clk -min $input_hold $apb_inputs
  set_output_delay -clock core_clk -max $apb_delay  $apb_outputs
  set_output_delay -clock core_clk -min $output_hold $apb_outputs
}

set_max_delay $through_delay -from $stream_inputs -to $stream_outputs

# =============================================================================
# Reset
# =============================================================================
# The synchronous reset reaches every register through one unbuffered net of
# the netlist. Its paths into registers are false until placement has
# buffered that net, so that they do not steer placement, and
# reset_timing.tcl lifts the exception at the clock tree stage, after which
# they are repaired and signed off. The exception names the registers alone,
# so that lifting it leaves the limit of the paths from port to port.
set_false_path -from [get_ports -quiet i_rst_n] -to [all_registers -data_pins]
