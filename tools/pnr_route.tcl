# Hold is repaired once more on extracted wires, because the stock flow's last repair works on
# global-route estimates and early port paths come out some tens of picoseconds shorter.
repair_routed_timing -hold_margin 5 -extract_args "-ext_model_file $::env(RCX_RULES)"

set wiring_report [open $::env(REPORTS_DIR)/5_wiring.rpt w]
puts $wiring_report "wiring faults [check_wiring]"
close $wiring_report
