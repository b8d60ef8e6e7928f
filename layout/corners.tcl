set corner_report $::env(REPORTS_DIR)/6_corners.rpt
close [open $corner_report w]

foreach corner $::env(CORNERS) {
  set channel [open $corner_report a]
  puts $channel "corner $corner"
  close $channel
  report_worst_slack -max -corner $corner >> $corner_report
  report_worst_slack -min -corner $corner >> $corner_report
}
