# The flow repairs hold on global routes after its last repair of slew and capacitance, and
# some of the hold buffers drive register file data pins past their slew limit. The design is
# repaired here once more, and hold again where the resizing took it below the margin, so that
# a design repair always comes last.
set drv_margin 10
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]
set wire_args {}
if {[info exists ::env(MAX_WIRE_LENGTH)]} {
  set wire_args [list -max_wire_length $::env(MAX_WIRE_LENGTH)]
}

proc drv_counts {} {
  return [format "slew %d, capacitance %d, fanout %d" \
    [sta::max_slew_violation_count] \
    [sta::max_capacitance_violation_count] \
    [sta::max_fanout_violation_count]]
}

proc legalize_and_reroute {} {
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
}

estimate_parasitics -global_routing
puts "limit violations after hold repair: [drv_counts]"

for {set round 1} {$round <= 3} {incr round} {
  repair_design -slew_margin $drv_margin -cap_margin $drv_margin {*}$wire_args -verbose
  legalize_and_reroute
  set hold_slack [worst_slack -min]
  puts [format "round %d: %s, hold slack %.1f ps" $round [drv_counts] $hold_slack]
  if {$hold_slack >= $hold_margin - 1.0 || $round == 3} {
    break
  }

  repair_timing -hold -hold_margin $hold_margin -verbose
  legalize_and_reroute
}
