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

# middle of the first M4 pin of a master, from its left edge
proc pin_middle {master} {
  foreach mterm [$master getMTerms] {
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if { [[$box getTechLayer] getName] eq "M4" } {
          return [expr {([$box xMin] + [$box xMax]) / 2}]
        }
      }
    }
  }
  error "[$master getName] has no pin on M4"
}

# The pins are 24 nm wide on M4. The column is moved left of the core edge until an M4 track
# crosses the middle of every pin, because flush at the edge the track crossed them 1 nm from their
# outer edge. This does not close the front top, whose router still reaches many of these pins
# through M5 vias over the pin and leaves about 2,100 violations there. Every clean layout so far had
# an M5 track 9 to 26 nm outside the outer edge of the pins, and the front has one 33 nm out.
set m4_tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M4]] getGridX]

set y [expr {double([$core yMin]) / $dbu + $halo_y}]
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $regfiles] {
  set master [$inst getMaster]
  set height [expr {double([$master getHeight]) / $dbu}]
  set middle [pin_middle $master]
  set flush [expr {[$core xMax] - [$master getWidth] - round($halo_x * $dbu)}]
  set track_x {}
  foreach track $m4_tracks {
    if { $track > $flush + $middle } {
      break
    }
    set track_x $track
  }
  if { $track_x eq "" } {
    error "no M4 track left of [$inst getName]"
  }
  set x [expr {double($track_x - $middle) / $dbu}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
  set y [expr {$y + $height + $gap}]
}
