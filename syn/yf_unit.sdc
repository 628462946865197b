# =============================================================================
# yf_unit.sdc : clock and port constraints of one unit alone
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
# A port between two units is an output of one and an input of the other, so
# the output delay of the driver and the input delay of the receiver add to
# one period and the two internal shares fit in one cycle. Outputs mostly
# leave a register and get the smaller share. The APB ports of yf_regs keep
# their top budget of 25 percent.
set output_delay [expr {0.60 * $clock_period}]
set input_delay  [expr {0.40 * $clock_period}]
set apb_delay    [expr {0.25 * $clock_period}]

# A path from port to port has no share left under that split. It is given
# 20 percent of the period here, and is timed whole, from the register that
# launches it to the register that takes it, in the run of the parent. The
# APB read path of yf_regs keeps its half period.
set through_delay [expr {$input_delay + $output_delay + 0.20 * $clock_period}]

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
set_input_delay  -clock core_clk -max $input_delay  $unit_inputs
set_input_delay  -clock core_clk -min 0.0           $unit_inputs
set_output_delay -clock core_clk -max $output_delay $unit_outputs
set_output_delay -clock core_clk -min 0.0           $unit_outputs

if {[llength $apb_inputs] > 0} {
  set_input_delay  -clock core_clk -max $apb_delay $apb_inputs
  set_output_delay -clock core_clk -max $apb_delay $apb_outputs
}

set_max_delay $through_delay -from $stream_inputs -to $stream_outputs
