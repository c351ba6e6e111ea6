# register files in a column at the right edge of the core, pins toward the core
# Their pin edges are dense (200 pins along 33.6 um), and where the macro placer turned two of them
# to face each other across their halos the router could not reach the pins. Placed and fixed here,
# they are left alone by the macro placer, which arranges the other macros around them.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap [expr {2 * $halo_y}]

set regfiles {}
foreach inst [$block getInsts] {
  if { [string match fakeregfile* [[$inst getMaster] getName]] } {
    lappend regfiles $inst
  }
}

set y [expr {double([$core yMin]) / $dbu + $halo_y}]
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $regfiles] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set x [expr {double([$core xMax]) / $dbu - $width - $halo_x}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
  set y [expr {$y + $height + $gap}]
}
