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

# left and right edge of the first M4 signal pin of a master, from its left edge
proc pin_edges {master} {
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] in {POWER GROUND} } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if { [[$box getTechLayer] getName] eq "M4" } {
          return [list [$box xMin] [$box xMax]]
        }
      }
    }
  }
  error "[$master getName] has no signal pin on M4"
}

# The pins are 24 nm wide on M4 and all start at the left edge of their macro. The column stands
# where an M4 track of the x grid crosses the middle of every pin (flush at the core edge it crossed
# them 1 nm from their outer edge), and where the nearest M5 track left of the pins lies 9 to 26 nm
# from their outer edge. At 33 and 44 nm an M5 track crosses the pins, and the router left about
# twice as many violations there. Both grids repeat every 0.144 um, and of the M4 positions that
# close to the core edge the one nearest the middle of that range is taken.
set tech [ord::get_db_tech]
set m5 [$tech findLayer M5]
set m4_tracks [[$block findTrackGrid [$tech findLayer M4]] getGridX]
set m5_tracks [[$block findTrackGrid $m5] getGridX]
set m5_clear_min [expr {round(0.009 * $dbu)}]
set m5_clear_max [expr {round(0.026 * $dbu)}]
set m5_pitch [expr {[lindex $m5_tracks 1] - [lindex $m5_tracks 0]}]

# distance from x to the nearest M5 track left of it
proc m5_clearance {x tracks} {
  set left ""
  foreach track $tracks {
    if { $track >= $x } {
      break
    }
    set left $track
  }
  if { $left eq "" } {
    error "no M5 track left of $x"
  }
  return [expr {$x - $left}]
}

set y [expr {double([$core yMin]) / $dbu + $halo_y}]
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $regfiles] {
  set master [$inst getMaster]
  set height [expr {double([$master getHeight]) / $dbu}]
  lassign [pin_edges $master] pin_outer pin_inner
  set middle [expr {($pin_outer + $pin_inner) / 2}]
  set flush [expr {[$core xMax] - [$master getWidth] - round($halo_x * $dbu)}]

  set candidates {}
  foreach track $m4_tracks {
    set x [expr {$track - $middle}]
    if { $x > $flush } {
      break
    }
    if { $x > $flush - $m5_pitch * 3 } {
      lappend candidates $x
    }
  }

  set best_x ""
  set best_miss ""
  foreach x $candidates {
    set clearance [m5_clearance $x $m5_tracks]
    if { $clearance < $m5_clear_min || $clearance > $m5_clear_max } {
      continue
    }
    set miss [expr {abs(2 * $clearance - $m5_clear_min - $m5_clear_max)}]
    if { $best_x eq "" || $miss < $best_miss } {
      set best_x $x
      set best_miss $miss
    }
  }
  if { $best_x eq "" } {
    error "no column position for [$inst getName] with an M4 track through its pins and an M5 track\
      $m5_clear_min to $m5_clear_max dbu outside them"
  }

  set x [expr {double($best_x) / $dbu}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM

  # place_macro may snap the location, so the placed one is checked
  lassign [$inst getLocation] placed_x placed_y
  set clearance [m5_clearance $placed_x $m5_tracks]
  if { $clearance < $m5_clear_min || $clearance > $m5_clear_max } {
    error "[$inst getName] was placed with an M5 track $clearance dbu outside its pins"
  }
  puts [format "register file %s at (%.3f, %.3f), M5 track %d dbu outside its pins" [$inst getName]\
    [expr {double($placed_x) / $dbu}] [expr {double($placed_y) / $dbu}] $clearance]

  # no M5 at the pins
  # The router reached many pins of fakeregfile_128x64 through vias from the M5 tracks over the
  # macro, just behind the pins, and the M4 patches of those vias ran into the macro's supply rails,
  # which start 24 nm behind its pins. M5 is therefore blocked for signal nets over a strip two M5
  # tracks wide behind the pins, so that the pins are reached on M4 from the core side.
  # The strip also takes in the M5 track just outside the pins. With that track open the router put
  # the vias of neighbouring pins on it, 0.144 um apart, and two tie nets into wdata_in[45] and [46]
  # of one front register file left an end-of-line keep-out violation between their M5 stubs.
  set strip_x [expr {$placed_x - $clearance - [$m5 getWidth] / 2}]
  set strip_end [expr {$placed_x + $pin_inner + 2 * $m5_pitch}]
  set obstruction [odb::dbObstruction_create $block $m5 $strip_x $placed_y \
    $strip_end [expr {$placed_y + [$master getHeight]}]]
  $obstruction setEffectiveWidth [$m5 getWidth]
  $obstruction setExceptPGNetsObstruction

  set y [expr {$y + $height + $gap}]
}
