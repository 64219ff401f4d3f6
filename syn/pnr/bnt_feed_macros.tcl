# feed handler macros in one row along the top of the core, turned R180 so that their pins
# (right edge) face a channel of 7.5 um or more. As in the bridge's line buffer, each pin edge
# sits halfway between two pairs of M5 power straps (pitch 5.4 um), and the row is half a
# track off the M4 grid, which puts the pins on M4 tracks. The macro placer left router
# violations at such pins in the bridge's line buffer.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / 1000.0}]
set core_right [expr {[$core xMax] / 1000.0}]
set core_top [expr {[$core yMax] / 1000.0}]
set dbu [$block getDbUnitsPerMicron]
set track 0.048
set strap_pitch 5.4
set channel 7.5

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
if {![llength $macros]} {
  error "no macros in [$block getName]"
}

set x_edge [expr {$core_left + 3.096}]
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]

  # first pin edge at least 0.1 um inside the core, then one channel to the next
  while {$x_edge - $width < $core_left + 0.1} {
    set x_edge [expr {$x_edge + $strap_pitch}]
  }
  set x [expr {$x_edge - $width}]
  set y [expr {(floor(($core_top - $height - 1.0) / $track) + 0.5) * $track}]
  if {$x_edge > $core_right - 1.0} {
    error "macro $name does not fit in a row of [expr {$core_right - $core_left}] um"
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R180 -exact
  $inst setPlacementStatus FIRM
  puts [format "macro %s at %.3f %.3f R180" $name $x $y]

  set x_edge [expr {$x_edge + ceil(($width + $channel) / $strap_pitch) * $strap_pitch}]
}
