set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# timing per corner, with recovery and removal in setup and hold
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set wns [worst_slack $side -corner $corner]
    set tns [total_negative_slack $side -corner $corner]
    puts $report [format "timing %s %s wns %.2f tns %.2f" $corner $check $wns $tns]
  }
}

# area and utilization as report_design_area gives them
sta::redirect_string_begin
report_design_area
set area_text [sta::redirect_string_end]
if { ![regexp {Design area ([0-9.]+) \S+ ([0-9.]+)% utilization} $area_text -> area utilization] } {
  error "signoff: no area in '$area_text'"
}
puts $report "area $area"
puts $report "utilization $utilization"

# cells of the netlist, without fillers, taps and decaps
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]] } {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

# a signal net with two or more pins needs wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $report "nets $nets"
puts $report "routed $routed"

# the reset's worst recovery and removal checks
sta::redirect_string_begin
report_checks -through [get_nets rst_sync_n] -path_delay min_max -format end
puts $report "reset_paths\n[sta::redirect_string_end]"
close $report
