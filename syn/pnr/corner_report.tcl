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

# Recovery and removal slack by corner, over the asynchronous set and clear pins of the registers.
# A unit without such pins writes none.
set async_pins [all_registers -async_pins]
puts $report [format "async_pins %d" [llength $async_pins]]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    set worst none
    if {[llength $async_pins] > 0} {
      set ends [find_timing_paths -to $async_pins -path_delay $min_max -scenes $corner \
        -group_path_count 1 -sort_by_slack]
      foreach end $ends {
        set slack [get_property $end slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst eq "none"} {
      puts $report [format "%s %s_wns_ps none" $corner $check]
    } else {
      puts $report [format "%s %s_wns_ps %.1f" $corner $check $worst]
    }
  }
}

# Limit violations by corner, counted from the violator report, which is also kept whole.
# The counts over all corners come from the timer's own counters and must agree with them.
set limits [open $::env(REPORTS_DIR)/6_limits.rpt w]
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_check_types -scenes $corner -max_slew -max_capacitance -max_fanout -violators \
    -no_line_splits
  set text [sta::redirect_string_end]
  puts $limits "corner $corner"
  puts $limits $text

  set kind ""
  array set violations {max_slew 0 max_capacitance 0 max_fanout 0}
  foreach line [split $text "\n"] {
    switch -regexp -- $line {
      {^max slew$} { set kind max_slew }
      {^max capacitance$} { set kind max_capacitance }
      {^max fanout$} { set kind max_fanout }
      {\(VIOLATED\)$} {
        if {$kind eq ""} {
          error "limit violation outside a section: $line"
        }
        incr violations($kind)
      }
    }
  }
  foreach kind {max_slew max_capacitance max_fanout} {
    puts $report [format "%s %s_violations %d" $corner $kind $violations($kind)]
  }
}
close $limits
puts $report [format "all max_slew_violations %d" [sta::max_slew_violation_count]]
puts $report [format "all max_capacitance_violations %d" [sta::max_capacitance_violation_count]]
puts $report [format "all max_fanout_violations %d" [sta::max_fanout_violation_count]]

# Neither the libraries nor the constraints may set a fanout limit, and the timer then gives a
# limit of about 1e30, which is written as none.
set fanout_limit [sta::max_fanout_check_limit]
if {$fanout_limit > 1e29} {
  puts $report "max_fanout_limit none"
} else {
  puts $report [format "max_fanout_limit %g" $fanout_limit]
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
