# after macro placement: pins onto the upper tracks, then the room check
set macro_scripts [file dirname [file normalize [info script]]]
source $macro_scripts/macro_align.tcl
source $macro_scripts/macro_room.tcl
