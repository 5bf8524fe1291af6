# the flow reports slack over all corners together, so each corner is written out on its own
set report_file $::env(REPORTS_DIR)/6_corners.rpt

# routed nets
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] ne "NULL" } {
    incr routed_nets
  }
}
set report [open $report_file w]
puts $report "nets $signal_nets routed $routed_nets"
close $report

# worst slack and endpoints
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set report [open $report_file a]
    puts $report "corner $corner $check"
    close $report
    report_checks -path_delay $delay -corner $corner -format slack_only >> $report_file
  }
}
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 5 >> $report_file
  }
}

# start and end of the worst path
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -format short >> $report_file
  }
}
