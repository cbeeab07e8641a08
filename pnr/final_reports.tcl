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

# =============================================================================
# Port timing
# =============================================================================
# Times in each port's worst path, measured from the clock edge at the clock
# port: the latest and earliest change of an output, and the latest and
# earliest arrival that an input allows. Two blocks on one clock connect port
# to port when the driver's output window lies inside the receiver's input
# window, less the wire between them.
proc port_base {port} {
  regsub {\[[0-9]+\]$} [get_name $port] {} base
  return $base
}

proc path_time {side ports scene edge} {
  set option [expr {$side eq "input" ? "-from" : "-to"}]
  set paths [find_timing_paths $option $ports -path_delay $edge -scene $scene \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    return ""
  }
  set path [lindex $paths 0]
  set points [get_property $path points]
  set slack [get_property $path slack]
  if {$side eq "output"} {
    return [get_property [lindex $points end] arrival]
  }
  set arrival [get_property [lindex $points 0] arrival]
  return [expr {$edge eq "max" ? $arrival + $slack : $arrival - $slack}]
}

set report [open $::env(REPORTS_DIR)/6_ports.rpt w]
set buses {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  dict lappend buses [port_base $port] $port
}
foreach corner $::env(CORNERS) {
  dict for {base ports} $buses {
    set side [get_property [lindex $ports 0] direction]
    set latest [path_time $side $ports $corner max]
    set earliest [path_time $side $ports $corner min]
    if {$latest eq "" || $earliest eq ""} {
      puts $report [format "port %s %s corner %s untimed" $base $side $corner]
    } else {
      puts $report [format "port %s %s corner %s latest %.3f earliest %.3f" \
        $base $side $corner $latest $earliest]
    }
  }
}
close $report
