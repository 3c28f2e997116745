# after macro placement: pins against the upper tracks where an inset is
# given, then the room check
set macro_scripts [file dirname [file normalize [info script]]]
if {[info exists ::env(MACRO_PIN_TRACK_INSET)]} {
  source $macro_scripts/macro_align.tcl
}
source $macro_scripts/macro_room.tcl
