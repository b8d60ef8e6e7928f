set signoff_report $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $signoff_report w]

# nets without wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted nets $unrouted"
close $channel

# design rules on the final wiring
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# worst slack by corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $signoff_report a]
    puts $channel "corner $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only >> $signoff_report
  }
}
