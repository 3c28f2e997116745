# no via onto the pin layer over a macro
# The register-file macros leave M4 open for 100 nm behind their pin edge,
# and their own M4 supply stripes end 48 nm in from it. A via from M5
# dropped onto a pin there lands too close to a stripe end, and the pin
# access does not see the stripes. A blockage on the cut layer above the
# pins over the whole macro keeps the router to reaching every pin on its
# own layer from the channel, as the obstruction of the other macros, which
# covers M4 to the edge, already does.

set block [ord::get_db_block]

set blocked {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "BLOCK"} {
    continue
  }
  set pin_layer {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set shape [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
    set pin_layer [$shape getTechLayer]
    break
  }
  if {$pin_layer eq ""} {
    continue
  }
  set cut [$pin_layer getUpperLayer]
  set box [$inst getBBox]
  odb::dbObstruction_create $block $cut [$box xMin] [$box yMin] [$box xMax] [$box yMax]
  dict incr blocked [$cut getName]
}
puts "via blockages over macros: [expr {[dict size $blocked] ? $blocked : "none"}]"
