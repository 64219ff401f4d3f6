# line buffer macros in two rows along the top and bottom of the core, turned R180 so that
# their pins (right edge) face a channel of about 8 um. Each pin edge sits halfway between two
# pairs of M5 power straps (pitch 5.4 um), and each row puts the pins on M4 tracks. Placed by
# the macro placer, or turned R0 in these rows, the macros left 400 to 1,300 router
# violations at their pins.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / 1000.0}]
set core_bottom [expr {[$core yMin] / 1000.0}]
set core_top [expr {[$core yMax] / 1000.0}]
set macro_height 33.6
set track 0.048

# straps at 0.24 to 0.55 um past each multiple of 5.4 um from the core edge; turned R180,
# the pins are on M4 tracks when the row is half a track off the grid
set macro_width 8.36
set first_edge [expr {$core_left + 3.096 + 5.4 - $macro_width}]
set column_pitch [expr {3 * 5.4}]
set top_row [expr {(floor(($core_top - $macro_height - 1.0) / $track) + 0.5) * $track}]
set bottom_row [expr {(ceil(($core_bottom + 1.0) / $track) + 0.5) * $track}]

set macros {
  {u_ram.g_data\[0\].u_macro} {u_ram.g_data\[1\].u_macro} {u_ram.g_data\[2\].u_macro}
  {u_ram.g_data\[3\].u_macro} {u_ram.g_data\[4\].u_macro} {u_ram.g_data\[5\].u_macro}
  {u_ram.g_data\[6\].u_macro} {u_ram.g_data\[7\].u_macro} {u_ram.u_mask_macro}
}
set index 0
foreach macro $macros {
  if {$index < 5} {
    set x [expr {$first_edge + $index * $column_pitch}]
    set y $top_row
  } else {
    set x [expr {$first_edge + ($index - 5) * $column_pitch}]
    set y $bottom_row
  }
  place_macro -macro_name $macro -location [list $x $y] -orientation R180 -exact
  [$block findInst $macro] setPlacementStatus FIRM
  incr index
}
