# Macro placement of lpc_data_buf

# Channel width in microns
set channel_width 10.0

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Read the core box
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

# Sort macros into tiles
set write_tiles [dict create]
set read_tiles [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_column\\?\[([0-9]+)\\?\]} $name -> column]} {
    error "lpc macros: no tile column in the name of $name"
  }
  if {[string match u_write_ram.* $name]} {
    dict set write_tiles $column $inst
  } elseif {[string match u_read_ram.* $name]} {
    dict set read_tiles $column $inst
  } else {
    error "lpc macros: $name belongs to neither RAM"
  }
}
if {[dict size $write_tiles] == 0 || [dict size $read_tiles] == 0} {
  error "lpc macros: expected tiles of both RAMs, found [dict size $write_tiles] write and\
    [dict size $read_tiles] read"
}

# Split the tiles between the columns
# Every signal pin of these macros sits on one edge in M4, and nearly all of
# their data nets run to ports, so each column faces its pin edge toward the
# core boundary across a channel of standard cells. A write tile of data bits
# goes west beside the read tile that takes its forward copies, and the tile
# of the byte mask, which has no such partner, goes east.
set west_column {}
set east_column {}
foreach column [lsort -integer [dict keys $read_tiles]] {
  lappend east_column [dict get $read_tiles $column]
}
foreach column [lsort -integer [dict keys $write_tiles]] {
  if {[dict exists $read_tiles $column]} {
    lappend west_column [dict get $write_tiles $column]
  } else {
    lappend east_column [dict get $write_tiles $column]
  }
}

# Stack one column
proc lpc_place_column {insts x_left orientation} {
  global dbu core_ly core_uy halo_y
  set total 0.0
  foreach inst $insts {
    set total [expr {$total + double([[$inst getMaster] getHeight]) / $dbu}]
  }
  set gap [expr {($core_uy - $core_ly - $total) / ([llength $insts] + 1)}]
  if {$gap < 2 * $halo_y} {
    error "lpc macros: a column of [llength $insts] macros leaves gaps of\
      [format %.2f $gap] um, below twice the halo"
  }
  set y [expr {$core_ly + $gap}]
  foreach inst $insts {
    set name [$inst getName]
    place_macro -macro_name $name -location [list $x_left $y] -orientation $orientation
    puts "lpc macros: $name at [format %.2f $x_left] [format %.2f $y] $orientation"
    set y [expr {$y + double([[$inst getMaster] getHeight]) / $dbu + $gap}]
  }
  return $gap
}

# Check column room
set macro_width [expr {double([[[lindex $west_column 0] getMaster] getWidth]) / $dbu}]
set west_x [expr {$core_lx + $channel_width}]
set east_x [expr {$core_ux - $channel_width - $macro_width}]
set inner_width [expr {$east_x - $west_x - $macro_width}]
if {$inner_width < 4 * $halo_x} {
  error "lpc macros: the core is [format %.1f [expr {$core_ux - $core_lx}]] um wide, which\
    leaves [format %.1f $inner_width] um between the macro columns"
}

set west_gap [lpc_place_column $west_column $west_x R0]
set east_gap [lpc_place_column $east_column $east_x MY]
puts "lpc macros: core [format %.1f [expr {$core_ux - $core_lx}]] x\
  [format %.1f [expr {$core_uy - $core_ly}]] um, [format %.1f $inner_width] um between\
  the columns, gaps [format %.2f $west_gap] um west and [format %.2f $east_gap] um east"
