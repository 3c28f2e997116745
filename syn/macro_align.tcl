# pins of the macros centred on the tracks of the layer above them
# The macro placer puts the pins on the tracks of their own layer (M4) but
# leaves the tracks of the layer above (M5) anywhere across them. Where an M5
# track falls just inside the pin edge, the router drops the via there and its
# M4 landing comes too close to the ends of the macro's own supply stripes
# (corner, end-of-line and spacing violations along the whole pin edge). Each
# macro is moved across by less than half a track pitch, so that the M5 track
# passes through the centre of its pins.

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

set moved 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set centre {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set centre [expr {([$pin xMin] + [$pin xMax]) / 2}]
    set layer [[lindex [[$iterm getMTerm] getMPins] 0] getGeometry]
    set pin_layer [[lindex $layer 0] getTechLayer]
    break
  }
  if {$centre eq ""} {
    continue
  }
  lassign [upper_tracks $block $tech $pin_layer] origin pitch
  set shift [expr {($origin - $centre) % $pitch}]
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
puts "macro pins centred on the upper tracks: $moved macros moved"
