# =============================================================================
# yf_top.sdc : clock and port constraints of yf_top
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
# Streaming and line ports leave 40 percent of the period to the logic outside
# the block. The APB read data and error are combinational from the APB
# inputs, so the APB ports get 25 percent each and the read path keeps half
# the period. Every minimum delay is 0, so hold is checked against an outside
# flop clocked at the same edge.
#
# The gang link to the partner instance takes the stream budget. Every link
# field leaves a register and enters one at the partner, so the wire between
# the two instances keeps most of the period and needs no rule of its own.
set stream_delay [expr {0.40 * $clock_period}]
set apb_delay    [expr {0.25 * $clock_period}]

set stream_inputs [get_ports {
  i_rst_n
  i_tx_tvalid
  i_tx_tdata[*]
  i_rx_tready
  i_line_rx_valid
  i_line_rx_llr[*]
  i_gang_link[*]
}]

set apb_inputs [get_ports {
  i_apb_psel
  i_apb_penable
  i_apb_pwrite
  i_apb_paddr[*]
  i_apb_pwdata[*]
  i_apb_pstrb[*]
  i_apb_pprot[*]
}]

set stream_outputs [get_ports {
  o_irq
  o_tx_tready
  o_rx_tvalid
  o_rx_tdata[*]
  o_rx_tuser
  o_line_tx_valid
  o_line_tx_data[*]
  o_line_tx_pilot[*]
  o_gang_link[*]
}]

set apb_outputs [get_ports {
  o_apb_prdata[*]
  o_apb_pready
  o_apb_pslverr
}]

# =============================================================================
# Input and output delays
# =============================================================================
set_input_delay  -clock core_clk -max $stream_delay $stream_inputs
set_input_delay  -clock core_clk -min 0.0           $stream_inputs
set_input_delay  -clock core_clk -max $apb_delay    $apb_inputs
set_input_delay  -clock core_clk -min 0.0           $apb_inputs

set_output_delay -clock core_clk -max $stream_delay $stream_outputs
set_output_delay -clock core_clk -min 0.0           $stream_outputs
set_output_delay -clock core_clk -max $apb_delay    $apb_outputs
set_output_delay -clock core_clk -min 0.0           $apb_outputs
