set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# slack by corner, in ps
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [worst_slack -corner $corner $min_max]
    set tns [total_negative_slack -corner $corner $min_max]
    puts $report [format "%s %s_wns_ps %.1f" $corner $check $wns]
    puts $report [format "%s %s_tns_ps %.1f" $corner $check $tns]
  }
}

# cells and routing
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {![is_physical_only_master [$inst getMaster]]} {
    incr cells
  }
}
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "cells $cells"
puts $report "nets_routed $routed"
puts $report "nets_unrouted $unrouted"
close $report
