# =============================================================================
# signoff.tcl : sign-off figures of the routed unit
# =============================================================================

set report $::env(REPORTS_DIR)/6_signoff.rpt

# =============================================================================
# Unrouted nets
# =============================================================================
# A signal net with two or more pins and no wire counts as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# =============================================================================
# Worst paths
# =============================================================================
set channel [open $report w]
puts $channel "unrouted_nets [format %d $unrouted]"
puts $channel "setup_ws_WC [sta::format_time [sta::worst_slack_scene [sta::find_scene WC] max] 1]"
puts $channel "hold_ws_BC [sta::format_time [sta::worst_slack_scene [sta::find_scene BC] min] 1]"
close $channel

report_checks -path_delay max -corner WC -group_path_count 3 -digits 1 >> $report
report_checks -path_delay min -corner BC -group_path_count 3 -digits 1 >> $report

# =============================================================================
# Clock tree
# =============================================================================
# The minimum port delays of yf_pnr.sdc are taken from these figures.
report_clock_latency -corner BC -digits 1 >> $report
report_clock_skew -hold -corner BC -digits 1 >> $report
