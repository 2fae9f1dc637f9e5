# =============================================================================
# signoff.tcl : slack, crossing bound and unrouted nets after routing
# =============================================================================

set corner_report $::env(REPORTS_DIR)/6_signoff.rpt
set corner_handle [open $corner_report w]
puts $corner_handle [format "%-8s %-8s %10s %12s %8s" \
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
    puts $corner_handle [format "%-8s %-8s %10.1f %12.1f %8d" \
      $corner $check $worst $tns $failing]

    report_checks -path_delay $delay -corner $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 \
      > $::env(REPORTS_DIR)/6_${corner}_${check}.rpt
  }
}

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------
# Every path between the clocks must be under the delay bound of the SDC, so
# each direction must show timed paths and no clock-period check. The words
# of the register handshake are found by name, and a pattern that matches no
# register fails, because the bound would then go unchecked on them.
set word_patterns {u_csr.*req_data_q* u_csr.*rsp_q*}
set word_cells {}
foreach pattern $word_patterns {
  set found {}
  foreach cell [get_cells -quiet $pattern] {
    if {[string match *DFF* [get_property $cell ref_name]]} {
      lappend found $cell
    }
  }
  if {[llength $found] == 0} {
    close $corner_handle
    error "no register matches the handshake word pattern $pattern"
  }
  lappend word_cells {*}$found
}

foreach corner $::env(CORNERS) {
  foreach {from to} {clk pclk pclk clk} {
    set ends [find_timing_paths -path_delay max -corner $corner \
      -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      close $corner_handle
      error "no path timed from $from to $to at corner $corner"
    }
    set tns 0.0
    set failing 0
    foreach path_end $ends {
      if {![$path_end is_path_delay]} {
        close $corner_handle
        error "path from $from to $to ends at [get_full_name [$path_end pin]] without the bound"
      }
      set slack [sta::time_sta_ui [$path_end slack]]
      if {$slack < 0} {
        set tns [expr {$tns + $slack}]
        incr failing
      }
    }
    set worst [sta::time_sta_ui [[lindex $ends 0] slack]]
    puts $corner_handle [format "%-8s %-8s %10.1f %12.1f %8d" \
      $corner "$from>$to" $worst $tns $failing]
  }

  set word_ends [find_timing_paths -path_delay max -corner $corner \
    -from $word_cells -group_path_count 1000000 -endpoint_path_count 1 \
    -sort_by_slack]
  set bounded 0
  foreach path_end $word_ends {
    if {[$path_end is_path_delay]} {
      incr bounded
    }
  }
  if {$bounded == 0} {
    close $corner_handle
    error "no handshake word path is under the bound at corner $corner"
  }
  puts $corner_handle [format "%-8s %-8s %10.1f %12s %8d" \
    $corner "words" [sta::time_sta_ui [[lindex $word_ends 0] slack]] "-" $bounded]

  report_checks -path_delay max -corner $corner -from $word_cells \
    -format full_clock_expanded -fields {slew cap fanout} -digits 1 \
    > $::env(REPORTS_DIR)/6_${corner}_words.rpt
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
