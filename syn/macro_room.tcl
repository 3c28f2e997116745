# room in front of the pin edges of the placed macros
# A pin edge fails when the die edge or another macro stands closer than
# MACRO_PIN_ROOM in front of it, or closer than twice that where the other
# macro has pins on the facing edge too. Only the span of the pins counts.
# Run after macro placement (POST_MACRO_PLACE_TCL), or alone on a saved
# design named by MACRO_ROOM_DB.

if {[info exists ::env(MACRO_ROOM_DB)]} {
  read_db $::env(MACRO_ROOM_DB)
}
if {[info exists ::env(MACRO_ROOM_REPORT)]} {
  set report_file $::env(MACRO_ROOM_REPORT)
} else {
  set report_file $::env(REPORTS_DIR)/2_2_macro_room.rpt
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set room [expr {round($::env(MACRO_PIN_ROOM) * $dbu)}]
set die [$block getDieArea]

proc to_um {value dbu} {
  return [format %.2f [expr {double($value) / $dbu}]]
}

# pin edges and the span of their pins
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  set xl [$box xMin]
  set yl [$box yMin]
  set xh [$box xMax]
  set yh [$box yMax]
  set spans [dict create]
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] <= $xl} {
      dict lappend spans left [$pin yMin] [$pin yMax]
    } elseif {[$pin xMax] >= $xh} {
      dict lappend spans right [$pin yMin] [$pin yMax]
    } elseif {[$pin yMin] <= $yl} {
      dict lappend spans bottom [$pin xMin] [$pin xMax]
    } elseif {[$pin yMax] >= $yh} {
      dict lappend spans top [$pin xMin] [$pin xMax]
    }
  }
  set edges [dict create]
  dict for {side coords} $spans {
    dict set edges $side [list [tcl::mathfunc::min {*}$coords] [tcl::mathfunc::max {*}$coords]]
  }
  lappend macros [list $inst $xl $yl $xh $yh $edges]
}

# nearest obstacle in front of one pin edge: the die edge, or a macro whose
# side overlaps the span of the pins
proc facing {macros die index side low high} {
  lassign [lindex $macros $index] inst xl yl xh yh edges
  switch $side {
    left {set gap [expr {$xl - [$die xMin]}]}
    right {set gap [expr {[$die xMax] - $xh}]}
    bottom {set gap [expr {$yl - [$die yMin]}]}
    top {set gap [expr {[$die yMax] - $yh}]}
  }
  set what "die edge"
  set pins 0
  set opposite [dict get {left right right left bottom top top bottom} $side]
  set other -1
  foreach entry $macros {
    incr other
    if {$other == $index} {
      continue
    }
    lassign $entry other_inst oxl oyl oxh oyh other_edges
    switch $side {
      left {
        set overlap [expr {$oyl < $high && $oyh > $low && $oxh <= $xl}]
        set distance [expr {$xl - $oxh}]
      }
      right {
        set overlap [expr {$oyl < $high && $oyh > $low && $oxl >= $xh}]
        set distance [expr {$oxl - $xh}]
      }
      bottom {
        set overlap [expr {$oxl < $high && $oxh > $low && $oyh <= $yl}]
        set distance [expr {$yl - $oyh}]
      }
      top {
        set overlap [expr {$oxl < $high && $oxh > $low && $oyl >= $yh}]
        set distance [expr {$oyl - $yh}]
      }
    }
    if {$overlap && $distance < $gap} {
      set gap $distance
      set what [$other_inst getName]
      set pins [dict exists $other_edges $opposite]
    }
  }
  return [list $gap $what $pins]
}

set out [open $report_file w]
set failed 0
set least {}
puts $out [format "%-6s %-6s %-6s %9s %17s  %s" result edge orient "room um" "x, y um" "macro (in front)"]
set index -1
foreach entry $macros {
  incr index
  lassign $entry inst xl yl xh yh edges
  dict for {side span} $edges {
    lassign [facing $macros $die $index $side {*}$span] gap what pins
    set need [expr {$pins ? 2 * $room : $room}]
    set result pass
    if {$gap < $need} {
      set result FAIL
      incr failed
    }
    if {$least eq "" || $gap < $least} {
      set least $gap
    }
    set note [expr {$pins ? ", its pins facing" : ""}]
    puts $out [format "%-6s %-6s %-6s %9s %17s  %s (%s%s)" $result $side [$inst getOrient] \
      [to_um $gap $dbu] "[to_um $xl $dbu], [to_um $yl $dbu]" [$inst getName] $what $note]
  }
}
set summary "macro pin edges: [llength $macros] macros, $failed edges without room,\
  least room [to_um $least $dbu] um"
puts $out $summary
close $out
puts $summary
if {$failed > 0} {
  error "macro pin edges without room, see $report_file"
}
