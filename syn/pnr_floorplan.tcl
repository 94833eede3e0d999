# Core size for the ports of a unit

# Sum cell and macro area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Pin layer pitch
set pitch 0.0
foreach layer_name {M4 M5} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set pitch [expr {max($pitch, double([$layer getPitch]) / $dbu)}]
}

# Lower the utilization until the core edge holds every port
# Every port takes LPC_PIN_TRACKS tracks on one of the four sides, which
# leaves room beside the two tracks that the pin placer keeps by default.
set ports [llength [$block getBTerms]]
set side_cells [expr {sqrt($cell_area * 100.0 / $::env(CORE_UTILIZATION))}]
set side_ports [expr {$ports * $pitch * $::env(LPC_PIN_TRACKS) / 4.0}]
puts "lpc floorplan: $ports ports, cell area [format %.1f $cell_area] um2,\
  core side [format %.1f $side_cells] um for the cells and [format %.1f $side_ports] um for the ports"

# Keep the core wide enough for the power straps and the rows
# A core of a few microns leaves no row room for a tap cell beside a flop,
# and detailed placement then fails, so the core side is at least
# LPC_MIN_CORE_SIDE microns.
set side [expr {max($side_ports, $::env(LPC_MIN_CORE_SIDE))}]
if {$side > $side_cells} {
  set ::env(CORE_UTILIZATION) [format %.2f [expr {100.0 * $cell_area / ($side * $side)}]]
  puts "lpc floorplan: core utilization lowered to $::env(CORE_UTILIZATION)% for a core side of\
    [format %.1f $side] um"
}
