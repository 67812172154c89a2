# Where a track of the layer above crosses a regfile macro's pins, the router drops vias onto
# them, and those vias break the spacing to the neighbouring pins, which sit on every second
# track, and to the macro's own supply bars, which it cannot repair. The cut layer above the
# pins is therefore blocked over each such macro once the supply grid has its vias, so the
# router reaches the pins on their own layer from outside the macro.
set block [ord::get_db_block]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile_* [$master getName]]} {
    continue
  }

  set pin_layers {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        lappend pin_layers [$box getTechLayer]
      }
    }
  }

  set box [$inst getBBox]
  foreach layer [lsort -unique $pin_layers] {
    odb::dbObstruction_create $block [$layer getUpperLayer] \
      [$box xMin] [$box yMin] [$box xMax] [$box yMax]
  }
}
