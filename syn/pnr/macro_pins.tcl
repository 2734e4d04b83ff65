# Keep vias off the pin edge of every RAM macro
#
# The macros have all their signal pins on M4 in one column at an edge, 24 nm from the ends of their M4 supply
# stripes, and the router otherwise drops onto such a pin from M5 or M3. The via's M4 landing and its minimum-area
# patch then reach into the supply stripe (shorts and spacing markers that no later pass moves). With V3 and V4
# blocked over the column, every pin is entered along M4 from outside the macro.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set outside [ord::microns_to_dbu 0.05]
set inside [ord::microns_to_dbu 0.06]
set track [ord::microns_to_dbu 0.048]
set blocked 0

foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # Extent of the signal pins
  set xs {}
  set ys {}
  foreach iterm [$inst getITerms] {
    set type [[$iterm getMTerm] getSigType]
    if { $type eq "POWER" || $type eq "GROUND" } {
      continue
    }
    set box [$iterm getBBox]
    lappend xs [$box xMin] [$box xMax]
    lappend ys [$box yMin] [$box yMax]
  }
  if { $xs eq "" } {
    continue
  }
  set left [tcl::mathfunc::min {*}$xs]
  set right [tcl::mathfunc::max {*}$xs]
  set bottom [expr {[tcl::mathfunc::min {*}$ys] - $track}]
  set top [expr {[tcl::mathfunc::max {*}$ys] + $track}]

  # Column on the left or the right edge
  if { $left == [[$inst getBBox] xMin] } {
    set left [expr {$left - $outside}]
    set right [expr {$right + $inside}]
  } else {
    set left [expr {$left - $inside}]
    set right [expr {$right + $outside}]
  }
  foreach layer {V3 V4} {
    odb::dbObstruction_create $block [$tech findLayer $layer] $left $bottom $right $top
  }
  incr blocked
}
puts "macro pins: vias blocked at the pin edge of $blocked macros"
