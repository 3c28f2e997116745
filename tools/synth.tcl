# gatesyn tools/synth.tcl BUILD [THREADS]

set build   [lindex $argv 0]
set threads [expr {[llength $argv] > 1 ? [lindex $argv 1] : 4}]
set root    [file normalize [file join [file dirname [info script]] ..]]
set out     [file join $root build syn $build]
set top     thr_top

file mkdir $out

# libraries
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs [file join $lib_dir asap7sc7p5t_$group]
}

# the cell libraries come first because the first file sets the time unit
read_liberty $cell_libs
read_liberty [lsort [glob [file join $lib_dir fake*.lib]]]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_thread_count $threads
set_reset_inputs rst_ni

# design
proc read_list {list} {
  set folder [file dirname $list]
  set channel [open $list]
  set words [regsub -all -line {//.*$} [read $channel] {}]
  close $channel
  foreach word $words {
    if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        read_rtl -include [file normalize [file join $folder $dir]]
      }
    } elseif {[regexp {^\+define\+(.*)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] {
        read_rtl -define $name
      }
    } elseif {$word eq "-F"} {
      set nested 1
      continue
    } elseif {[info exists nested]} {
      unset nested
      read_list [file normalize [file join $folder $word]]
    } else {
      read_rtl [file normalize [file join $folder $word]]
    }
  }
}

read_rtl -top $top
read_list [file join $root syn thr_$build.f]
set_keep_hierarchy -ports thr_ingress thr_mcast thr_assembler thr_send thr_tx thr_rx thr_reorder thr_regs \
  thr_resync
link_design $top
read_sdc [file join $root syn thr_top.sdc]

synthesize -effort medium

# netlist and reports
write_netlist [file join $out $top.v]

report_results > [file join $out results.rpt]
report_wns -as_given > [file join $out wns.rpt]
report_tns -as_given > [file join $out tns.rpt]
report_cell_usage > [file join $out cells.rpt]
report_design_area > [file join $out area.rpt]
report_memories > [file join $out memories.rpt]
report_estimate -path_count 4 > [file join $out estimate.rpt]

# every failing endpoint, in one line and in full
report_checks -as_given -slack_max 0 -path_count 1000000 -format end > [file join $out violators.rpt]
report_checks -as_given -slack_max 0 -path_count 1000000 -format full > [file join $out violator_paths.rpt]
report_checks -as_given -path_count 20 -format full > [file join $out paths.rpt]
