# gatesyn tools/synth.tcl TOP FILELIST OUTDIR SDC THREADS
lassign $argv top filelist outdir sdc threads

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend corner_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}

# The memory macros have one typical corner only, so they are timed there beside slow cells. They
# are read after the cells, which set the time unit.
set macro_libs [lsort [glob $lib_dir/fakeregfile_*.lib $lib_dir/fakeram7_*.lib]]

# units kept apart in mel_top for the per-unit report
set units {mel_csr mel_prof mel_ctx mel_sched mel_rd mel_wr mel_sbuf mel_fmap mel_array mel_norm mel_err}

# expand a file list: sources, +define+, +incdir+ and nested -f, paths from the current folder
proc read_filelist {path} {
  set fh [open $path]
  set words [regsub -all {//[^\n]*} [read $fh] ""]
  close $fh
  set expect_list 0
  foreach word $words {
    if {$expect_list} {
      read_filelist $word
      set expect_list 0
    } elseif {$word eq "-f"} {
      set expect_list 1
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { read_rtl -define $define }
      }
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { read_rtl -include $dir }
      }
    } else {
      read_rtl $word
    }
  }
}

file mkdir $outdir
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $corner_libs
read_liberty $macro_libs
read_filelist $filelist
read_rtl -top $top
set_design_rules -same_polarity
if {$top eq "mel_top"} {
  set_keep_hierarchy $units
}
# The 256 array cells are alike, so one cell is built for every place. Built flat, the design
# outgrew the 24 GB of a run.
if {$top in {mel_top mel_array}} {
  set_keep_hierarchy -ports mel_array_cell
}
set_thread_count $threads
link_design $top
read_sdc $sdc

# Buffer trees are built for nets that reach four or more register or macro data pins, as the
# router's repair would, because a macro pin loads about ten times a cell input. hand_over 0 keeps
# every tree in the netlist instead of leaving the large ones to placement, so report_checks times
# the netlist with its buffers in place.
set_layout_estimate -figures {pin_trees 4 hand_over 0}
synthesize

write_netlist $outdir/$top.v
report_cell_usage > $outdir/cells.rpt
report_memories > $outdir/memories.rpt
report_checks -path_count 50 -path_delay max > $outdir/timing_max.rpt
report_checks -path_count 50 -format end > $outdir/worst_paths.rpt
report_estimate -path_count 4 > $outdir/estimate.rpt

# Recovery at the asynchronous set and clear pins. In mel_top their reset comes from the synchronizer's
# register, and a unit alone takes it at its rst_n, timed like its other inputs.
set async_pins [all_registers -async_pins]
set recovery none
if {[llength $async_pins] > 0} {
  report_checks -to $async_pins -path_count 1 > $outdir/recovery.rpt
  report_checks -to $async_pins -path_count 1 -format end > $outdir/recovery_end.tmp
  set fh [open $outdir/recovery_end.tmp]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^Endpoint \S+, slack (-?[0-9.]+)} $line -> slack]} {
      set recovery [format %.1f $slack]
    }
  }
  close $fh
  file delete $outdir/recovery_end.tmp
  if {$recovery eq "none"} {
    error "no recovery path to [llength $async_pins] asynchronous pins"
  }
}

# the estimate's paths as {slack from to kind}, where a pin with a "/" is a register pin
proc estimate_paths {path} {
  set paths {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> from to slack]} {
      set kind [expr {[string match */* $from] ? "reg" : "port"}]-[expr {[string match */* $to] ? "reg" : "port"}]
      lappend paths [list $slack $from $to $kind]
    } elseif {[string match "Path from*" $line]} {
      error "unparsed estimate line: $line"
    }
  }
  close $fh
  if {[llength $paths] == 0} {
    error "no paths in $path"
  }
  return [lsort -real -index 0 $paths]
}

# the unit of mel_top that holds a pin, by the instance name u_<unit without mel_>
proc pin_unit {pin units top} {
  set instance [lindex [split $pin /] 0]
  foreach unit $units {
    if {$instance eq "u_[string range $unit 4 end]"} {
      return $unit
    }
  }
  return $top
}

# a path counts to the unit of its end, or of its start where it ends in the top
proc path_unit {from to units top} {
  if {$top ne "mel_top"} {
    return $top
  }
  set unit [pin_unit $to $units $top]
  return [expr {$unit eq $top ? [pin_unit $from $units $top] : $unit}]
}

# The estimate lists the latest paths of each kind for the whole design, so a unit with none of
# them listed is bounded by the latest slack listed for each kind that was listed in full.
set est_paths [estimate_paths $outdir/estimate.rpt]
set est_worst {}
set kind_bound {}
foreach entry $est_paths {
  lassign $entry slack from to kind
  set unit [path_unit $from $to $units $top]
  if {![dict exists $est_worst $unit]} {
    dict set est_worst $unit $slack
  }
  dict lappend kind_bound $kind $slack
}
set est_floor ""
dict for {kind slacks} $kind_bound {
  if {[llength $slacks] >= 4} {
    set latest [lindex $slacks end]
    if {$est_floor eq "" || $latest < $est_floor} {
      set est_floor $latest
    }
  }
}
proc unit_estimate {unit} {
  global est_worst est_floor
  if {[dict exists $est_worst $unit]} {
    return [format %.1f [dict get $est_worst $unit]]
  }
  return [expr {$est_floor eq "" ? "none" : [format ">=%.1f" $est_floor]}]
}

set by_unit [open $outdir/paths_by_unit.rpt w]
puts $by_unit "layout estimate, the latest paths of each kind (ps)"
foreach entry $est_paths {
  lassign $entry slack from to kind
  set unit [path_unit $from $to $units $top]
  puts $by_unit [format "  %-10s %10.1f  %-9s %s -> %s" $unit $slack $kind $from $to]
}
close $by_unit

# slack, cells and area by unit, with the cells of the modules kept below a unit
proc read_usage {path} {
  set own {}
  set children {}
  set module ""
  set in_list 0
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^=== (\S+) ===} $line -> name]} {
      set module $name
      set in_list 0
    } elseif {[string match ===* $line]} {
      set module ""
      set in_list 0
    } elseif {$module ne "" && [regexp {^\s+(\d+)\s+([0-9.]+) cells} $line -> cells area]} {
      dict set own $module [list $cells $area]
    } elseif {$module ne "" && [regexp {^\s+\d+\s+-\s+submodules} $line]} {
      set in_list 1
    } elseif {$in_list && [regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> count child]} {
      dict lappend children $module [list $count $child]
    } else {
      set in_list 0
    }
  }
  close $fh
  set usage {}
  dict for {module counts} $own {
    dict set usage $module [module_total $module $own $children]
  }
  return $usage
}

proc module_total {module own children} {
  lassign [expr {[dict exists $own $module] ? [dict get $own $module] : {0 0.0}}] cells area
  if {[dict exists $children $module]} {
    foreach entry [dict get $children $module] {
      lassign $entry count child
      lassign [module_total $child $own $children] child_cells child_area
      set cells [expr {$cells + $count * $child_cells}]
      set area [expr {$area + $count * $child_area}]
    }
  }
  return [list $cells [format %.3f $area]]
}

set usage [read_usage $outdir/cells.rpt]
set summary [open $outdir/units.rpt w]
puts $summary [format "%-12s %10s %12s %12s %8s %12s" unit wns_ps tns_ps est_wns_ps cells area_um2]
# Every endpoint is reported once, worst first, and sorted into units by its instance, because
# a report for each unit of three million cells takes minutes.
if {$top eq "mel_top"} {
  report_checks -path_count 100000000 -format end > $outdir/endpoints.tmp
  set unit_wns {}
  set unit_tns {}
  set unit_lines {}
  set fh [open $outdir/endpoints.tmp]
  while {[gets $fh line] >= 0} {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> pin slack]} {
      if {[string match Endpoint* $line]} {
        error "unparsed endpoint line: $line"
      }
      continue
    }
    set unit [pin_unit $pin $units $top]
    if {![dict exists $unit_wns $unit]} {
      dict set unit_wns $unit $slack
      dict set unit_tns $unit 0.0
    }
    if {$slack < 0} {
      dict set unit_tns $unit [expr {[dict get $unit_tns $unit] + $slack}]
    }
    if {![dict exists $unit_lines $unit] || [llength [dict get $unit_lines $unit]] < 20} {
      dict lappend unit_lines $unit $line
    }
  }
  close $fh
  file delete $outdir/endpoints.tmp
  if {[dict size $unit_wns] == 0} {
    error "no endpoints reported"
  }

  set by_unit [open $outdir/paths_by_unit.rpt a]
  foreach unit $units {
    if {![dict exists $unit_wns $unit]} {
      continue
    }
    puts $by_unit "\n$unit, the 20 latest endpoints of the netlist"
    puts $by_unit [join [dict get $unit_lines $unit] "\n"]
    set figures {"" ""}
    dict for {module counts} $usage {
      if {$module eq $unit || [string match ${unit}__* $module] || [string match ${unit}\$* $module]} {
        set figures $counts
      }
    }
    puts $summary [format "%-12s %10.1f %12.1f %12s %8s %12s" $unit [dict get $unit_wns $unit] \
      [dict get $unit_tns $unit] [unit_estimate $unit] {*}$figures]
  }
  close $by_unit
}
report_cell_usage -flat > $outdir/cells_flat.rpt
puts $summary [format "%-12s %10.1f %12.1f %12.1f %8s %12s" $top [worst_slack -max] [total_negative_slack -max] \
  [lindex $est_paths 0 0] {*}[lindex [read_usage $outdir/cells_flat.rpt] 1]]
puts $summary [format "recovery_wns_ps %s over %d asynchronous pins" $recovery [llength $async_pins]]
close $summary
report_wns -max
report_tns -max
