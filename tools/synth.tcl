# gatesyn tools/synth.tcl TOP FILELIST OUTDIR SDC THREADS
lassign $argv top filelist outdir sdc threads

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend corner_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}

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
read_filelist $filelist
read_rtl -top $top
set_design_rules -same_polarity
set_thread_count $threads
link_design $top
read_sdc $sdc
synthesize

write_netlist $outdir/$top.v
report_cell_usage > $outdir/cells.rpt
report_checks -path_count 20 -path_delay max > $outdir/timing_max.rpt
report_wns -max
report_tns -max
