# Move every macro by less than one track so that its pins lie on the routing tracks. The ASAP7
# fake memories have 24 nm pins at their edge, and off-track pins end in M4 spacing faults.
set block [ord::get_db_block]
set tech [ord::get_db_tech]

proc track_phase {block tech layer_name axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer_name]]
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

lassign [track_phase $block $tech M4 y] y_origin y_pitch
lassign [track_phase $block $tech M5 x] x_origin x_pitch

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      break
    }
  }
  set pin_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set pin_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
  set shift_x [expr {($pin_x - $x_origin) % $x_pitch}]
  set shift_y [expr {($pin_y - $y_origin) % $y_pitch}]
  if {$shift_x == 0 && $shift_y == 0} {
    continue
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x - $shift_x}] [expr {$y - $shift_y}]
  $inst setPlacementStatus $status
  puts "macro [$inst getName] moved by [expr {-$shift_x}] [expr {-$shift_y}] dbu onto the tracks"
}
