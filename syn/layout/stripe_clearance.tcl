# Macro clearance from the supply stripes

# Move each shadow-tag macro sideways until its pin column stands at least 1 um from the M5 stripes
# of the core grid. With a stripe pair 0.2 um in front of its pins the router dropped V4 onto 18 of
# them through the keep-out of pin_access.tcl, and this macro's M4 rails begin 0.024 um past its pins.
set clear_masters {fakeregfile_128x64}
set clearance 1.0

# Stripe pairs of the platform grid: VSS and VDD, 0.12 um wide and 0.072 um apart, every 5.4 um
# from 0.3 um past the left edge of the core, the offset naming the centre of the VSS stripe
set stripe_pitch 5.4
set stripe_first 0.3
set stripe_span [expr {0.12 + 0.072 + 0.12}]
set move_step 0.048

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Return the left and right edge of the signal pins of an instance, in um
proc pin_column {inst dbu} {
  set left ""
  set right ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    set x0 [expr {double([$box xMin]) / $dbu}]
    set x1 [expr {double([$box xMax]) / $dbu}]
    if {$left eq "" || $x0 < $left} {
      set left $x0
    }
    if {$right eq "" || $x1 > $right} {
      set right $x1
    }
  }
  return [list $left $right]
}

# Return the distance from a pin column to the nearest stripe pair
proc stripe_gap {left right core_left first pitch span} {
  set origin [expr {$core_left + $first - 0.06}]
  set period [expr {floor(($left - $origin) / $pitch)}]
  set gap ""
  foreach k [list [expr {$period - 1}] $period [expr {$period + 1}]] {
    set s0 [expr {$origin + $k * $pitch}]
    set s1 [expr {$s0 + $span}]
    if {$right <= $s0} {
      set d [expr {$s0 - $right}]
    } elseif {$left >= $s1} {
      set d [expr {$left - $s1}]
    } else {
      set d 0.0
    }
    if {$gap eq "" || $d < $gap} {
      set gap $d
    }
  }
  return $gap
}

# Tell whether a box, grown by the halo, stays in the core and clear of every other macro
proc box_free {block inst x0 y0 x1 y1 halo_x halo_y dbu} {
  set core [$block getCoreArea]
  if {$x0 * $dbu < [$core xMin] || $x1 * $dbu > [$core xMax]} {
    return 0
  }
  foreach other [$block getInsts] {
    if {$other eq $inst || ![[$other getMaster] isBlock]} {
      continue
    }
    set box [$other getBBox]
    if {($x0 - $halo_x) * $dbu < [$box xMax] && ($x1 + $halo_x) * $dbu > [$box xMin] &&
        ($y0 - $halo_y) * $dbu < [$box yMax] && ($y1 + $halo_y) * $dbu > [$box yMin]} {
      return 0
    }
  }
  return 1
}

set moved 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ni $clear_masters} {
    continue
  }
  lassign [pin_column $inst $dbu] left right
  set gap [stripe_gap $left $right $core_left $stripe_first $stripe_pitch $stripe_span]
  if {$gap >= $clearance} {
    puts [format "layout: %s pins %.3f um from the stripes" [$inst getName] $gap]
    continue
  }

  # Try the shortest shift first, to the right and to the left by turns
  set box [$inst getBBox]
  set bx0 [expr {double([$box xMin]) / $dbu}]
  set bx1 [expr {double([$box xMax]) / $dbu}]
  set by0 [expr {double([$box yMin]) / $dbu}]
  set by1 [expr {double([$box yMax]) / $dbu}]
  set shift ""
  for {set step 1} {$step <= 120 && $shift eq ""} {incr step} {
    foreach sign {1 -1} {
      set dx [expr {$sign * $step * $move_step}]
      set new_gap [stripe_gap [expr {$left + $dx}] [expr {$right + $dx}] $core_left \
                     $stripe_first $stripe_pitch $stripe_span]
      if {$new_gap >= $clearance &&
          [box_free $block $inst [expr {$bx0 + $dx}] $by0 [expr {$bx1 + $dx}] $by1 $halo_x $halo_y $dbu]} {
        set shift $dx
        set gap $new_gap
        break
      }
    }
  }
  if {$shift eq ""} {
    error "layout: no place within 5.8 um keeps [$inst getName] 1 um from the stripes"
  }

  # Move the macro and fix it again
  set location [$inst getLocation]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[lindex $location 0] + round($shift * $dbu)}] [lindex $location 1]
  $inst setPlacementStatus $status
  incr moved
  puts [format "layout: %s moved %+.3f um, pins %.3f um from the stripes" [$inst getName] $shift $gap]
}
puts "layout: $moved macros moved off the supply stripes"
