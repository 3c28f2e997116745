# worst slack at each corner and the nets left without wires, after the final report

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set out [open $report_file w]

# unrounded, so that a slack a little below zero is not written as zero
foreach corner $::env(CORNERS) {
  puts $out "setup $corner [worst_slack -max -corner $corner]"
  puts $out "hold $corner [worst_slack -min -corner $corner]"
}

# a signal net with two or more pins needs a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted nets $unrouted"
close $out
puts "layout figures written to $report_file"
