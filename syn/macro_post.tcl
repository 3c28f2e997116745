# after the macro placer, for make pnr-macros: pins against the upper tracks,
# the room check, then the placement for the committed file
set macro_scripts [file dirname [file normalize [info script]]]
source $macro_scripts/macro_align.tcl
source $macro_scripts/macro_room.tcl
source $macro_scripts/macro_export.tcl
