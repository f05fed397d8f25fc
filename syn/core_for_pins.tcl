# Core for the pins: lower CORE_UTILIZATION where the die edge is too short

# The floorplan counts the cell area after dead logic is gone, so we remove it
# here first. The flow's own call right after this script then finds nothing.
eliminate_dead_logic

proc core_for_pins { } {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set dbu [$tech getDbUnitsPerMicron]

  # Cell and macro area, as the floorplan counts it
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
  }
  set area [expr {$area / ($dbu * $dbu)}]

  # Signal pins
  set pins 0
  foreach bterm [$block getBTerms] {
    if {[lsearch -exact {POWER GROUND} [$bterm getSigType]] < 0} {
      incr pins
    }
  }

  # One pin a track on the pin layers
  set pitch 0
  foreach name $::env(CORE_PIN_LAYERS) {
    set pitch [expr {max($pitch, [[$tech findLayer $name] getPitch])}]
  }
  set pitch [expr {double($pitch) / $dbu}]

  # The pin placer leaves 15 tracks, at most 1 um, free at each end of an edge.
  # We keep one track more there against rounding.
  set corner_tracks [expr {int(ceil(min(15 * $pitch, 1.0) / $pitch)) + 1}]

  set utilization $::env(CORE_UTILIZATION)
  set aspect $::env(CORE_ASPECT_RATIO)
  set margin $::env(CORE_MARGIN)

  # Die width plus height that the pins need, and the core width behind it
  set edges [expr {$pitch * (ceil($pins / 2.0) + 4 * $corner_tracks)}]
  set pin_width [expr {($edges - 4 * $margin) / (1 + $aspect)}]
  set area_width [expr {sqrt($area / ($utilization / 100.0) / $aspect)}]

  puts [format "Core for the pins: %d pins, %.1f um2 of cells, core width %.2f um by area, %.2f um by pins" \
    $pins $area $area_width $pin_width]
  if {$pin_width <= $area_width} {
    return
  }

  # Rounded down, so the core comes out no smaller than the pins need
  set pin_utilization [expr {floor(10000.0 * $area / ($aspect * $pin_width * $pin_width)) / 100.0}]
  puts [format "Core for the pins: CORE_UTILIZATION %s lowered to %.2f" $utilization $pin_utilization]
  set ::env(CORE_UTILIZATION) $pin_utilization
}

core_for_pins
