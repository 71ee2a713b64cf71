# An M5 obstruction over each macro's pin strip makes the router reach the
# pins by M4 from outside. A via dropped onto one of these small pins needs an
# M4 patch that runs into the macro's supply bars.
set block [ord::get_db_block]
set ::macro_pin_strips {}
set m5 [[ord::get_db_tech] findLayer M5]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set strip {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    foreach shape [$iterm getGeometries] {
      lassign $shape layer box
      if {[$layer getName] ne "M4"} {
        continue
      }
      if {$strip eq {}} {
        set strip [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      } else {
        lassign $strip x1 y1 x2 y2
        set strip [list [expr {min($x1, [$box xMin])}] [expr {min($y1, [$box yMin])}] \
          [expr {max($x2, [$box xMax])}] [expr {max($y2, [$box yMax])}]]
      }
    }
  }
  if {$strip eq {}} {
    continue
  }
  # the strip runs from the pins to 0.1 um inside the macro
  set inside [ord::microns_to_dbu 0.1]
  set bbox [$inst getBBox]
  lassign $strip x1 y1 x2 y2
  if {$x1 - [$bbox xMin] < [$bbox xMax] - $x2} {
    set x1 [$bbox xMin]
    set x2 [expr {[$bbox xMin] + $inside}]
  } else {
    set x1 [expr {[$bbox xMax] - $inside}]
    set x2 [$bbox xMax]
  }
  lappend ::macro_pin_strips [odb::dbObstruction_create $block $m5 $x1 $y1 $x2 $y2]
}
