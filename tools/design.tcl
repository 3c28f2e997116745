# ASAP7 RVT slow-corner cells, then the memory macros
proc read_libraries {} {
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
}

# units kept as modules of their own
set units {thr_ingress thr_mcast thr_assembler thr_send thr_tx thr_rx thr_reorder thr_regs thr_resync}

# a file list of syn/ as read_rtl calls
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
