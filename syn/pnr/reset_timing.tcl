# =============================================================================
# reset_timing.tcl : time the reset paths from the clock tree on
# =============================================================================

# Some window parts have no reset port, and the command refuses an empty list.
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports -to [all_registers -data_pins]
}
