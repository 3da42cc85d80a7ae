# Register file columns

# The register file has all its pins on M4 along one long edge, 0.024 um from its own
# supply straps, so a via dropped on a pin breaks the spacing to them. With the pins facing
# a narrow channel, or wires crossing the macros, the router dropped such vias at every
# macro. Here the macros stand in columns, and each pair of columns faces one band of cells
# from both sides (the left column turned MY, the right one R0), so every pin leaves on M4
# straight into the band. Each pin lies on an M4 track and halfway between two M5 tracks.
# Other macros are left to the macro placer, on the right of the columns.
set master_name fakeregfile_128x64
set macro_width 8.36
set macro_height 33.6
set pin_centre 0.012
set stack_gap 1.44
set back_gap 1.44
set edge_gap 1.0
set min_band 12.0
set m4_pitch 0.048
set m5_pitch 0.048
set m5_offset 0.012

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

# Round x up so that a pin centre at this offset from x lies halfway between M5 tracks
proc pin_column_x {x offset} {
  global m5_pitch m5_offset
  set base [expr {$m5_offset + $m5_pitch / 2.0 - $offset}]
  set steps [expr {int(ceil(($x - $base) / $m5_pitch - 1e-9))}]
  return [expr {$base + $steps * $m5_pitch}]
}

# Round y up to the M4 pitch, which puts every pin on an M4 track
proc track_y {y} {
  global m4_pitch
  return [expr {int(ceil($y / $m4_pitch - 1e-9)) * $m4_pitch}]
}

# Collect the register files in name order, so each RAM keeps its macros together, and
# leave room on the right for the other macros
set macros {}
set other_width 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] eq $master_name} {
    lappend macros [$inst getName]
  } elseif {[$master isBlock]} {
    set other_width [expr {$other_width + double([$master getWidth]) / $dbu + 10.0}]
  }
}
set macros [lsort -dictionary $macros]
set count [llength $macros]
if {$count == 0} {
  utl::error FLW 911 "No $master_name macro to place."
}

# Size the columns to the core height and the bands to what is left of its width
set per_column [expr {int(($core_uy - $core_ly - 2 * $edge_gap + $stack_gap) / \
  ($macro_height + $stack_gap))}]
set num_pairs [expr {($count + 2 * $per_column - 1) / (2 * $per_column)}]
set per_column [expr {($count + 2 * $num_pairs - 1) / (2 * $num_pairs)}]
set span [expr {$core_ux - $core_lx - 2 * $edge_gap - $other_width}]
set band [expr {($span - $num_pairs * 2 * $macro_width - ($num_pairs - 1) * $back_gap) / \
  $num_pairs}]
if {$band < $min_band} {
  utl::error FLW 912 "The cell bands between the macro columns are $band um, under $min_band um."
}
puts [format "Register file columns: %d macros in %d pairs of columns of up to %d, bands %.3f um" \
  $count $num_pairs $per_column $band]

# Place each macro and fix it for the macro placer
set index 0
set left [expr {$core_lx + $edge_gap}]
for {set pair 0} {$pair < $num_pairs} {incr pair} {
  set left_x [pin_column_x $left [expr {$macro_width - $pin_centre}]]
  set right_x [pin_column_x [expr {$left_x + $macro_width + $band}] $pin_centre]
  foreach {x orient} [list $left_x MY $right_x R0] {
    set y [track_y [expr {$core_ly + $edge_gap}]]
    for {set row 0} {$row < $per_column && $index < $count} {incr row} {
      set name [lindex $macros $index]
      place_macro -macro_name $name -location [list $x $y] -orientation $orient -exact
      [$block findInst $name] setPlacementStatus FIRM
      set y [track_y [expr {$y + $macro_height + $stack_gap}]]
      incr index
    }
  }
  set left [expr {$right_x + $macro_width + $back_gap}]
}
puts [format "Register file columns: %d placed, columns end at x = %.3f um" $index \
  [expr {$left - $back_gap}]]
