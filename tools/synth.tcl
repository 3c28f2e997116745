# gatesyn tools/synth.tcl BUILD [THREADS]

set build   [lindex $argv 0]
set threads [expr {[llength $argv] > 1 ? [lindex $argv 1] : 4}]
set root    [file normalize [file join [file dirname [info script]] ..]]
set out     [file join $root build syn $build]
set top     thr_top

file mkdir $out

source [file join $root tools design.tcl]

read_libraries
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_thread_count $threads
set_reset_inputs rst_ni

# a register stores the value of its source, never the complement, as the equivalence check needs
set_design_rules -same_polarity

# design
read_rtl -top $top
read_list [file join $root syn thr_$build.f]
set_keep_hierarchy -ports {*}$units
link_design $top
read_sdc [file join $root syn thr_top.sdc]

# inner stages guide the equivalence check and do not change the netlist
# stages of an earlier run go, so that none sits beside a netlist it does not belong to
file delete -force [file join $out stages]
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -effort medium -stages [file join $out stages]
} else {
  synthesize -effort medium
}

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

# endpoints within 500 ps of failing, one line each, for the margin of each unit
report_checks -as_given -slack_max 500 -path_count 1000000 -format end > [file join $out near.rpt]
