read_db $::env(LAYOUT_DB)
set faults [check_wiring]

set report [open $::env(LAYOUT_WIRING_REPORT) w]
puts $report "wiring faults $faults"
close $report
