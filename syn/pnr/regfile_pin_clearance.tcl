# Register file pin clearance

# Keep M5 clear in a strip along the pin edge of every register file, so that a wire
# climbs to M5 only once it has left the edge on M4. A via on a pin, or just beside it,
# breaks the spacing to the macro's own M4 supply straps, which end 0.024 um from the
# pins. Without the strip, only the two pin edges that M5 supply straps happened to
# cover routed clean in the counter. Every unit with these macros uses the strip,
# because an obstruction on one M5 track inside the edge routed clean at one router
# seed and not at another.
set master_name fakeregfile_128x64
set band_clearance 0.5
set macro_clearance 0.3
set end_clearance 0.5

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer M5]
if {$layer eq "NULL" || $layer eq ""} {
  utl::error FLW 921 "The technology has no M5 layer."
}
set band_dbu [expr {int(round($band_clearance * $dbu))}]
set macro_dbu [expr {int(round($macro_clearance * $dbu))}]
set end_dbu [expr {int(round($end_clearance * $dbu))}]

# Collect the M5 supply straps. The strips leave them out, because the router counts a
# strap inside a blockage as a short.
set straps {}
foreach net_name {VDD VSS} {
  set net [$block findNet $net_name]
  if {$net eq "NULL" || $net eq ""} {
    utl::error FLW 923 "There is no $net_name net."
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if {![$sbox isVia] && [[$sbox getTechLayer] getName] eq "M5"} {
        lappend straps [list [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
      }
    }
  }
}

set count 0
set pieces 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne $master_name} {
    continue
  }

  # Bound the signal pins of the macro
  set pins_lx {}
  set pins_ly {}
  set pins_ux {}
  set pins_uy {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set rect [$iterm getBBox]
    lappend pins_lx [$rect xMin]
    lappend pins_ly [$rect yMin]
    lappend pins_ux [$rect xMax]
    lappend pins_uy [$rect yMax]
  }
  if {[llength $pins_lx] == 0} {
    utl::error FLW 922 "[$inst getName] has no signal pin."
  }
  set pins_lx [tcl::mathfunc::min {*}$pins_lx]
  set pins_ly [tcl::mathfunc::min {*}$pins_ly]
  set pins_ux [tcl::mathfunc::max {*}$pins_ux]
  set pins_uy [tcl::mathfunc::max {*}$pins_uy]

  # Open the strip towards the cells, on whichever side of the macro its pins lie
  set box [$inst getBBox]
  set centre_x [expr {([$box xMin] + [$box xMax]) / 2}]
  if {$pins_ux < $centre_x} {
    set strip_lx [expr {$pins_lx - $band_dbu}]
    set strip_ux [expr {$pins_lx + $macro_dbu}]
  } else {
    set strip_lx [expr {$pins_ux - $macro_dbu}]
    set strip_ux [expr {$pins_ux + $band_dbu}]
  }
  set strip_ly [expr {$pins_ly - $end_dbu}]
  set strip_uy [expr {$pins_uy + $end_dbu}]

  # Cut the straps out of the strip, with the spacing of a wide wire on each side
  set gaps {}
  foreach strap $straps {
    lassign $strap lx ly ux uy
    if {$ux > $strip_lx && $lx < $strip_ux && $uy > $strip_ly && $ly < $strip_uy} {
      set spacing [$layer getSpacing [expr {$ux - $lx}] [expr {$strip_uy - $strip_ly}]]
      lappend gaps [list [expr {$lx - $spacing}] [expr {$ux + $spacing}]]
    }
  }
  set left $strip_lx
  foreach gap [lsort -integer -index 0 $gaps] {
    lassign $gap gap_lx gap_ux
    if {$gap_lx > $left} {
      odb::dbObstruction_create $block $layer $left $strip_ly $gap_lx $strip_uy
      incr pieces
    }
    set left [expr {max($left, $gap_ux)}]
  }
  if {$left < $strip_ux} {
    odb::dbObstruction_create $block $layer $left $strip_ly $strip_ux $strip_uy
    incr pieces
  }
  incr count
}
puts [format "Register file pin clearance: M5 kept clear beside %d pin edges in %d pieces,\
  %.3f um into the cells" $count $pieces $band_clearance]
