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
# Setup and hold are both judged at both corners.
set channel [open $report w]
puts $channel "unrouted_nets [format %d $unrouted]"
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  puts $channel "setup_ws_$corner [sta::format_time [sta::worst_slack_scene $scene max] 1]"
  puts $channel "hold_ws_$corner [sta::format_time [sta::worst_slack_scene $scene min] 1]"
}
close $channel

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 3 -digits 1 >> $report
  report_checks -path_delay min -corner $corner -group_path_count 3 -digits 1 >> $report
}

# =============================================================================
# Clock tree
# =============================================================================
# The minimum port delays of yf_pnr.sdc are taken from these figures.
report_clock_latency -corner BC -digits 1 >> $report
report_clock_skew -hold -corner BC -digits 1 >> $report
