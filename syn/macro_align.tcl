# macro pins set against the tracks of the layer above them
# The macro placer puts the pins on the tracks of their own layer (M4) but
# leaves the tracks of the layer above (M5) anywhere across them. Each macro
# is moved across by less than half a track pitch, so that the nearest M5
# track over the macro lies MACRO_PIN_TRACK_INSET um beyond the inner end of
# its pins; a negative value puts it inside the pins, -0.012 on their centre.

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

proc upper_tracks {block tech pin_layer} {
  set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set grid [$block findTrackGrid $upper]
  set xs [$grid getGridX]
  set origin [lindex $xs 0]
  set pitch [expr {[lindex $xs 1] - $origin}]
  return [list $origin $pitch]
}

set inset [expr {round($::env(MACRO_PIN_TRACK_INSET) * [$block getDbUnitsPerMicron])}]

set moved 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  set target {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] <= [$box xMin]} {
      set target [expr {[$pin xMax] + $inset}]
    } else {
      set target [expr {[$pin xMin] - $inset}]
    }
    set layer [[lindex [[$iterm getMTerm] getMPins] 0] getGeometry]
    set pin_layer [[lindex $layer 0] getTechLayer]
    break
  }
  if {$target eq ""} {
    continue
  }
  lassign [upper_tracks $block $tech $pin_layer] origin pitch
  set shift [expr {($origin - $target) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  if {$shift == 0} {
    continue
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}
puts "macro pins set against the upper tracks: $moved macros moved"
