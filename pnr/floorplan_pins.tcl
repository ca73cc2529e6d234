# Core size for the unit's ports

# Lower the utilization of a unit with many ports, so that the die edge holds
# every pin. The pin placer takes every second track on metal 4 and metal 5,
# about 0.1 um of edge per pin, and 0.125 um is counted to leave room at the
# corners.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die_side [expr {$pins * 0.125 / 4.0}]
set core_side [expr {$die_side - 2.0 * $::env(CORE_MARGIN)}]
set utilization $::env(CORE_UTILIZATION)
if {$core_side > 0 && 100.0 * $area / ($core_side * $core_side) < $utilization} {
  set utilization [format %.1f [expr {100.0 * $area / ($core_side * $core_side)}]]
  set ::env(CORE_UTILIZATION) $utilization
}
puts "floorplan pins: $pins ports, [format %.1f $area] um2 of cells, utilization $utilization %"
