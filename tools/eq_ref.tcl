# gatesyn tools/eq_ref.tcl BUILD MODULE FILE

set build  [lindex $argv 0]
set module [lindex $argv 1]
set file   [lindex $argv 2]
set root   [file normalize [file join [file dirname [info script]] ..]]

source [file join $root tools design.tcl]

read_libraries

# the top is compared with its units as black boxes
read_rtl -top $module
if {$module eq "thr_top"} {
  foreach unit $units {
    read_rtl -blackbox $unit
  }
}
read_list [file join $root syn thr_$build.f]

write_reference -findings $file.found $file
