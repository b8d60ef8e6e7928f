set wiring_report [open $::env(REPORTS_DIR)/5_wiring.rpt w]
puts $wiring_report "wiring faults [check_wiring]"
close $wiring_report
