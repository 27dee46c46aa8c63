# ==============================================================================
# signoff_report.tcl : slack by corner and unrouted nets
# ==============================================================================

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

# ------------------------------------------------------------------------------
# Worst slack by corner
# ------------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner \
                -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $signoff "slack $corner $check none"
      continue
    }
    set worst [get_property [lindex $ends 0] slack]
    foreach end $ends {
      set worst [expr {min($worst, [get_property $end slack])}]
    }
    puts $signoff [format "slack %s %s %.1f" $corner $check $worst]
  }
}

# ------------------------------------------------------------------------------
# Routing
# ------------------------------------------------------------------------------
# A signal net with two or more pins needs wires; one with a single pin
# (an output that nothing reads) needs none.
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $signoff "nets routed [expr {$signal_nets - [llength $unrouted]}] of $signal_nets"
foreach name [lrange $unrouted 0 19] {
  puts $signoff "unrouted $name"
}

# ------------------------------------------------------------------------------
# Worst paths by corner
# ------------------------------------------------------------------------------
close $signoff
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -format end >> $signoff_file
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -format end >> $signoff_file
  report_checks -path_delay max -corner $corner >> $signoff_file
}
