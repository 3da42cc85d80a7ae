# Policer register file placement

# The register file has all its pins on M4 along one long edge, 0.024 um from its own
# supply straps. Every macro is therefore turned the same way (R0, pins on the left) and
# placed with a routing channel of its own on that side, and each pin is set halfway between
# two M5 tracks. A via dropped on the pin itself breaks the spacing to the straps, so the
# router must leave the pin on M4 and change layer in the channel.

# Macro, channel and track sizes in microns
set macro_width 8.36
set macro_height 33.6
set num_columns 10
set channel 5.52
set stack_gap 1.44
set edge_gap 1.0
set m4_pitch 0.048
set m5_pitch 0.048
set m5_offset 0.012
set pin_offset 0.012

# Read the core box
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

# Round x up so that the pin centre lies halfway between M5 tracks
proc pin_column_x {x} {
  global m5_pitch m5_offset pin_offset
  set base [expr {$m5_offset + $m5_pitch / 2.0 - $pin_offset}]
  set steps [expr {int(ceil(($x - $base) / $m5_pitch - 1e-9))}]
  return [expr {$base + $steps * $m5_pitch}]
}

# Round y to the M4 pitch, which puts every pin on an M4 track
proc track_y {y direction} {
  global m4_pitch
  if {$direction eq "up"} {
    set steps [expr {int(ceil($y / $m4_pitch - 1e-9))}]
  } else {
    set steps [expr {int(floor($y / $m4_pitch + 1e-9))}]
  }
  return [expr {$steps * $m4_pitch}]
}

# Collect the macros by RAM, column and row of the wrapper
set macros [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {u_(\w+)_ram\.g_macros\.g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} $name -> ram row column]} {
    utl::error FLW 901 "Macro $name is not a policer RAM."
  }
  dict set macros "$ram $column $row" $inst
}
puts "Policer macros: [dict size $macros] found"

# Fill the four macro rows, two below and two above the cell band
set row_y [dict create]
dict set row_y bottom_outer [track_y [expr {$core_ly + $edge_gap}] up]
dict set row_y bottom_inner [expr {[dict get $row_y bottom_outer] + $macro_height + $stack_gap}]
dict set row_y top_outer [track_y [expr {$core_uy - $edge_gap - $macro_height}] down]
dict set row_y top_inner [expr {[dict get $row_y top_outer] - $macro_height - $stack_gap}]

# Check that the cells keep a band
set band [expr {[dict get $row_y top_inner] - [dict get $row_y bottom_inner] - $macro_height}]
if {$band < 10.0} {
  utl::error FLW 902 "The cell band between the macro rows is $band um, under 10 um."
}

# Order the macros of each row by column, the last-update RAM at the right
set order {
  bottom_outer {{cfg 1 0} {cfg 1 1} {cfg 1 2} {cfg 1 3} {cfg 1 4} {cfg 1 5} {cfg 1 6} {cfg 1 7} {last 0 6} {last 0 7}}
  bottom_inner {{cfg 0 0} {cfg 0 1} {cfg 0 2} {cfg 0 3} {cfg 0 4} {cfg 0 5} {cfg 0 6} {cfg 0 7} {last 0 4} {last 0 5}}
  top_inner {{token 0 0} {token 0 1} {token 0 2} {token 0 3} {token 0 4} {token 0 5} {token 0 6} {token 0 7} {last 0 0} {last 0 1}}
  top_outer {{token 1 0} {token 1 1} {token 1 2} {token 1 3} {token 1 4} {token 1 5} {token 1 6} {token 1 7} {last 0 2} {last 0 3}}
}

# Place each macro and fix it for the macro placer
set placed 0
set array_ux 0.0
foreach {row_name keys} $order {
  set y [dict get $row_y $row_name]
  for {set column 0} {$column < $num_columns} {incr column} {
    set key [lindex $keys $column]
    if {![dict exists $macros $key]} {
      utl::error FLW 903 "No policer macro for $key."
    }
    set inst [dict get $macros $key]
    set x [pin_column_x [expr {$core_lx + $channel + $column * ($macro_width + $channel)}]]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0 -exact
    $inst setPlacementStatus FIRM
    set array_ux [expr {max($array_ux, $x + $macro_width)}]
    incr placed
  }
}

# Check that every macro is placed and the cells keep a strip on the right
if {$placed != [dict size $macros]} {
  utl::error FLW 904 "Placed $placed of [dict size $macros] policer macros."
}
if {$array_ux > $core_ux - 10.0} {
  utl::error FLW 905 "The macro rows reach x = $array_ux um, leaving under 10 um of cells on the right."
}
puts [format "Policer macros: %d placed, rows end at x = %.3f um, cell band %.3f um high" \
  $placed $array_ux $band]
