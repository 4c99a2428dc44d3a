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
report_checks -path_count 20 -path_delay max > $outdir/timing_max.rpt
report_checks -path_count 10 -format end > $outdir/worst_paths.rpt
report_estimate -path_count 4 > $outdir/estimate.rpt

# the estimate's paths by module: {module slack from to}, and each module's worst
proc estimate_paths {path} {
  set paths {}
  set module ""
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^Module (\S+):} $line -> name]} {
      set module $name
    } elseif {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)} $line -> from to slack]} {
      if {$module eq ""} {
        error "estimate path outside a module: $line"
      }
      lappend paths [list $module $slack $from $to]
    } elseif {[string match "Path from*" $line]} {
      error "unparsed estimate line: $line"
    }
  }
  close $fh
  if {[llength $paths] == 0} {
    error "no paths in $path"
  }
  return $paths
}

proc unit_of {module units} {
  foreach unit $units {
    if {$module eq $unit || [string match ${unit}__* $module] || [string match ${unit}\$* $module]} {
      return $unit
    }
  }
  return $module
}

set est_paths [lsort -real -index 1 [estimate_paths $outdir/estimate.rpt]]
set est_worst {}
foreach entry $est_paths {
  set unit [unit_of [lindex $entry 0] $units]
  if {![dict exists $est_worst $unit]} {
    dict set est_worst $unit [lindex $entry 1]
  }
}
set fh [open $outdir/estimate_worst.rpt w]
puts $fh "the 20 latest paths of report_estimate, by unit (ps)"
set worst20 [lrange $est_paths 0 19]
set groups $units
if {[lsearch -exact $units $top] < 0} {
  lappend groups $top
}
foreach unit $groups {
  set rows {}
  foreach entry $worst20 {
    if {[unit_of [lindex $entry 0] $units] eq $unit} {
      lappend rows $entry
    }
  }
  if {[llength $rows] == 0} {
    continue
  }
  puts $fh "\n$unit"
  foreach entry $rows {
    lassign $entry module slack from to
    puts $fh [format "  %10.1f  %s -> %s  (%s)" $slack $from $to $module]
  }
}
close $fh

# slack, cells and area by unit
proc read_usage {path} {
  set usage {}
  set module ""
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^=== (\S+) ===} $line -> name]} {
      set module $name
    } elseif {$module ne "" && [regexp {^\s+(\d+)\s+([0-9.]+) cells} $line -> cells area]} {
      dict set usage $module [list $cells $area]
    }
  }
  close $fh
  return $usage
}

proc endpoint_slacks {path} {
  set slacks {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {slack (-?[0-9.]+)} $line -> slack]} {
      lappend slacks $slack
    }
  }
  close $fh
  return $slacks
}

set usage [read_usage $outdir/cells.rpt]
set summary [open $outdir/units.rpt w]
puts $summary [format "%-12s %10s %12s %12s %8s %12s" unit wns_ps tns_ps est_wns_ps cells area_um2]
if {$top eq "mel_top"} {
  foreach unit $units {
    set instance u_[string range $unit 4 end]
    set ends [get_cells -quiet $instance/*]
    if {[llength $ends] == 0} {
      continue
    }
    report_checks -path_count 1 -format end -to $ends > $outdir/unit_worst.tmp
    report_checks -path_count 1 -to $ends > $outdir/worst_path_$unit.rpt
    report_checks -path_count 1000000 -slack_max 0 -format end -to $ends > $outdir/unit_failing.tmp
    set wns [lindex [endpoint_slacks $outdir/unit_worst.tmp] 0]
    set tns 0.0
    foreach slack [endpoint_slacks $outdir/unit_failing.tmp] {
      set tns [expr {$tns + $slack}]
    }
    set figures {"" ""}
    dict for {module counts} $usage {
      if {$module eq $unit || [string match ${unit}__* $module] || [string match ${unit}\$* $module]} {
        set figures $counts
      }
    }
    set est [expr {[dict exists $est_worst $unit] ? [format %.1f [dict get $est_worst $unit]] : "none"}]
    puts $summary [format "%-12s %10s %12.1f %12s %8s %12s" $unit $wns $tns $est {*}$figures]
  }
  file delete $outdir/unit_worst.tmp $outdir/unit_failing.tmp
}
report_cell_usage -flat > $outdir/cells_flat.rpt
puts $summary [format "%-12s %10.1f %12.1f %12.1f %8s %12s" $top [worst_slack -max] [total_negative_slack -max] \
  [lindex $est_paths 0 1] {*}[lindex [read_usage $outdir/cells_flat.rpt] 1]]
close $summary
report_wns -max
report_tns -max
