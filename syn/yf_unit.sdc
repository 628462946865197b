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
# Ports between units get the stream budget of the top on both sides. The APB
# ports of yf_regs keep their top budget of 25 percent.
set unit_delay [expr {0.40 * $clock_period}]
set apb_delay  [expr {0.25 * $clock_period}]

set unit_inputs  [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set apb_inputs   [get_ports -quiet {i_apb_*}]
set apb_outputs  [get_ports -quiet {o_apb_*}]

# =============================================================================
# Input and output delays
# =============================================================================
set_input_delay  -clock core_clk -max $unit_delay $unit_inputs
set_input_delay  -clock core_clk -min 0.0         $unit_inputs
set_output_delay -clock core_clk -max $unit_delay $unit_outputs
set_output_delay -clock core_clk -min 0.0         $unit_outputs

if {[llength $apb_inputs] > 0} {
  set_input_delay  -clock core_clk -max $apb_delay $apb_inputs
  set_output_delay -clock core_clk -max $apb_delay $apb_outputs
}
