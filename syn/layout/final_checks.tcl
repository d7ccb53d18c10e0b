# Sign-off figures of the routed block

set report_file $::env(REPORTS_DIR)/6_layout_checks.rpt
set out [open $report_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count cells and area by kind
set macros 0
set macro_area 0.0
set cells 0
set cell_area 0.0
set physical 0
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[string match BLOCK* $type]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[string match CORE_SPACER $type] || [string match CORE_WELLTAP $type] ||
            [string match ENDCAP* $type] || [string match FILL* [$master getName]] ||
            [string match DECAP* [$master getName]] || [string match TAPCELL* [$master getName]]} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
puts $out "=== area"
puts $out [format "die %.2f x %.2f um" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $out [format "core area %.1f um2" $core_area]
puts $out [format "standard cells %d, area %.1f um2" $cells $cell_area]
puts $out [format "macros %d, area %.1f um2" $macros $macro_area]
puts $out "fill, decap and tap cells $physical"
puts $out "hold buffers $hold_buffers"
puts $out [format "utilization %.2f %%" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# Find nets with pins on more than one cell or port that carry no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "layout: unrouted net [$net getName]"
  }
}
puts $out "=== routing"
puts $out "signal nets $nets, unrouted $unrouted"

# Sum setup and hold slack per corner
foreach corner $::env(CORNERS) {
  puts $out "=== corner $corner"
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                    -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      error "layout: no $check path at corner $corner"
    }
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -corner $corner -slack_max 0.0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$slack < 0.0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    puts $out [format "%s worst slack %.1f ps, total negative slack %.1f ps, failing endpoints %d" \
                 $check $worst $total $failing]
  }
}
puts $out "=== end"
close $out
puts "layout: sign-off figures in $report_file"
