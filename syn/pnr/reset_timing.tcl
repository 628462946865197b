# =============================================================================
# reset_timing.tcl : time the reset paths from the clock tree on
# =============================================================================

unset_path_exceptions -from [get_ports i_rst_n]
