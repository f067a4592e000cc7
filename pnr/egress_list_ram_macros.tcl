# Register-file macros of the egress list RAM
# Every pin of these macros lies on one edge. The macro placer turned those edges toward
# the die edge, where the pins met the unit's I/O pins and the router left several
# hundred violations, so we place both macros here with their pins facing the middle of
# the core, where the unit's few cells sit, and lock them.
set block [ord::get_db_block]
set core [$block getCoreArea]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros $inst
  }
}
if {[llength $macros] != 2} {
  error "egress list RAM: expected two macros, found [llength $macros]"
}

# Deeper macro on the left, mirrored so that its pins face right
set macros [lsort -command {apply {{a b} {
  expr {[[$b getMaster] getHeight] - [[$a getMaster] getHeight]}
}}} $macros]
set margin [expr {([$core xMax] - [$core xMin]) / 5}]

foreach inst $macros side {left right} {
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  if {$side eq "left"} {
    set x [expr {[$core xMin] + $margin}]
    set orient MY
  } else {
    set x [expr {[$core xMax] - $margin - $width}]
    set orient R0
  }
  set y [expr {([$core yMin] + [$core yMax] - $height) / 2}]
  place_macro -macro_name [$inst getName] -orientation $orient \
    -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]]
  $inst setPlacementStatus LOCKED
  set box [$inst getBBox]
  puts "egress list RAM: [$inst getName] $orient, lower left at [ord::dbu_to_microns [$box xMin]] [ord::dbu_to_microns [$box yMin]] um"
}
