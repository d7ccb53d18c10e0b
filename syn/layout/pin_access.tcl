# Macro pin access

# Keep V4 off every signal pin of the macros and 0.1 um around it, so that the router reaches the
# pins on M4 from the side. The pins are 0.024 um squares at the macro's edge with its M4 supply
# rails 0.048 um inside, and the M4 end of a via dropped onto a pin from M5 reaches those rails.
set block [ord::get_db_block]
set cut_layer [[ord::get_db_tech] findLayer V4]
set margin [ord::microns_to_dbu 0.1]
set pins 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    odb::dbObstruction_create $block $cut_layer [expr {[$box xMin] - $margin}] \
      [expr {[$box yMin] - $margin}] [expr {[$box xMax] + $margin}] [expr {[$box yMax] + $margin}]
    incr pins
  }
}
puts "layout: V4 kept off $pins macro pins"
