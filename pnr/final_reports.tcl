# =============================================================================
# final_reports.tcl : slack per corner and routing completeness
# =============================================================================
# The finish report gives the worst slack over all corners together, so the
# slack of each corner is written here, after its parasitics are read.

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# =============================================================================
# Clocks
# =============================================================================
foreach clock [all_clocks] {
  puts $report [format "clock %s period %.3f" [get_name $clock] \
    [get_property $clock period]]
}

# =============================================================================
# Slack per corner
# =============================================================================
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $report [format "corner %s %s worst %.3f total %.3f" $corner $check \
      [worst_slack $side -scene $corner] \
      [total_negative_slack $side -scene $corner]]
  }
}

# =============================================================================
# Routing
# =============================================================================
# A net of two or more pins without a wire is counted as unrouted. The
# connectivity check also finds wires that stop short of a pin.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  incr signal_nets
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $report [format "nets %d unrouted %d connected %d" $signal_nets \
  $unrouted_nets [design_is_routed -verbose]]

close $report
