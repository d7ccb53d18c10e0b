# Stripe clearance check

# Measure the built grid, because the move before it assumes the stripe pitch and offset
set clear_masters {fakeregfile_128x64}
set clearance 1.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Collect the M5 stripes of both supplies
set stripes {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if {[$sbox isVia] || [[$sbox getTechLayer] getName] ne "M5"} {
        continue
      }
      lappend stripes [list [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
    }
  }
}
if {[llength $stripes] == 0} {
  error "layout: no M5 supply stripe found"
}

# Measure each listed macro's pin column against the stripes beside it
set failed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ni $clear_masters} {
    continue
  }
  set left ""
  set right ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$left eq "" || [$box xMin] < $left} {
      set left [$box xMin]
    }
    if {$right eq "" || [$box xMax] > $right} {
      set right [$box xMax]
    }
  }
  set inst_box [$inst getBBox]
  set gap ""
  foreach stripe $stripes {
    lassign $stripe x0 y0 x1 y1
    if {$y1 <= [$inst_box yMin] || $y0 >= [$inst_box yMax]} {
      continue
    }
    if {$x1 <= $left} {
      set d [expr {$left - $x1}]
    } elseif {$x0 >= $right} {
      set d [expr {$x0 - $right}]
    } else {
      set d 0
    }
    if {$gap eq "" || $d < $gap} {
      set gap $d
    }
  }
  set gap_um [expr {double($gap) / $dbu}]
  puts [format "layout: %s pins %.3f um from the nearest M5 stripe" [$inst getName] $gap_um]
  if {$gap_um < $clearance} {
    incr failed
  }
}
if {$failed > 0} {
  error "layout: $failed shadow-tag macros have an M5 stripe within $clearance um of their pins"
}
