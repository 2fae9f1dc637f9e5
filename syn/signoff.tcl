# =============================================================================
# signoff.tcl : slack at each corner and unrouted nets after routing
# =============================================================================

set corner_report $::env(REPORTS_DIR)/6_signoff.rpt
set corner_handle [open $corner_report w]
puts $corner_handle [format "%-8s %-6s %10s %12s %8s" \
  "Corner" "Check" "WNS (ps)" "TNS (ps)" "Failing"]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst_paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $worst_paths] == 0} {
      close $corner_handle
      error "no $check path timed at corner $corner"
    }
    set worst [sta::time_sta_ui [[lindex $worst_paths 0] slack]]

    # Every failing endpoint, one path each, for the total
    set tns 0.0
    set failing 0
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set tns [expr {$tns + [sta::time_sta_ui [$path_end slack]]}]
      incr failing
    }
    puts $corner_handle [format "%-8s %-6s %10.1f %12.1f %8d" \
      $corner $check $worst $tns $failing]

    report_checks -path_delay $delay -corner $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 \
      > $::env(REPORTS_DIR)/6_${corner}_${check}.rpt
  }
}

# Signal nets with two or more pins and no wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $corner_handle [format "%-15s %d" "Signal nets" $signal_nets]
puts $corner_handle [format "%-15s %d" "Unrouted nets" $unrouted]
close $corner_handle
