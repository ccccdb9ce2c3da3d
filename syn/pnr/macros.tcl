# Every RAM macro of the platform has all its pins on its left edge, so the
# macros stand in pairs of columns whose pin edges face each other across a
# routing channel (IMD_MACRO_CHANNEL um), the left column mirrored. The rows
# split into a lower and an upper group with a strip for logic between them
# (IMD_MACRO_STRIP um, else the halos alone), and the array is centred in
# the core. Macros are taken in name order, so that the macros of one RAM
# share a channel.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] eq "BLOCK" } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]

set columns $::env(IMD_MACRO_COLUMNS)
if { $columns % 2 != 0 } {
  error "IMD_MACRO_COLUMNS must be even, not $columns"
}
set rows [expr { ($count + $columns - 1) / $columns }]
set lower [expr { ($rows + 1) / 2 }]
set channel $::env(IMD_MACRO_CHANNEL)
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set strip [expr { 2 * $halo_y }]
if { [info exists ::env(IMD_MACRO_STRIP)] } {
  set strip $::env(IMD_MACRO_STRIP)
}

# SIZES
set master [[lindex $macros 0 1] getMaster]
set dbu [$block getDbUnitsPerMicron]
set width [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
foreach entry $macros {
  if { [[lindex $entry 1] getMaster] ne $master } {
    error "macros of more than one size: [[lindex $macros 0 1] getName], [lindex $entry 0]"
  }
}
set pairs [expr { $columns / 2 }]
set pair_width [expr { 2 * $width + $channel }]
set array_width [expr { $pairs * $pair_width + ($pairs - 1) * 2 * $halo_x }]
set row_pitch [expr { $height + 2 * $halo_y }]
set array_height [expr { $rows * $height + ($rows - 1) * 2 * $halo_y }]
if { $rows > 1 } {
  set array_height [expr { $array_height - 2 * $halo_y + $strip }]
}

set core [$block getCoreArea]
set core_x [expr { double([$core xMin]) / $dbu }]
set core_y [expr { double([$core yMin]) / $dbu }]
set core_width [expr { double([$core dx]) / $dbu }]
set core_height [expr { double([$core dy]) / $dbu }]
if { $array_width + 2 * $halo_x > $core_width || $array_height + 2 * $halo_y > $core_height } {
  error [format "macro array of %.1f by %.1f um does not fit the core of %.1f by %.1f um" \
    $array_width $array_height $core_width $core_height]
}
set x0 [expr { $core_x + ($core_width - $array_width) / 2 }]
set y0 [expr { $core_y + ($core_height - $array_height) / 2 }]
set y_top [expr { $y0 + $array_height - $height }]

# PLACEMENT
# Each pair fills its rows from the bottom, left then right.
set index 0
foreach entry $macros {
  set pair [expr { $index / (2 * $rows) }]
  set row [expr { ($index % (2 * $rows)) / 2 }]
  set side [expr { $index % 2 }]
  set x [expr { $x0 + $pair * ($pair_width + 2 * $halo_x) + $side * ($width + $channel) }]
  if { $row < $lower } {
    set y [expr { $y0 + $row * $row_pitch }]
  } else {
    set y [expr { $y_top - ($rows - 1 - $row) * $row_pitch }]
  }
  set orientation [expr { $side == 0 ? "MY" : "R0" }]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr index
}
puts [format "placed %d macros in %d columns and %d rows, %.1f by %.1f um" \
  $count $columns $rows $array_width $array_height]
