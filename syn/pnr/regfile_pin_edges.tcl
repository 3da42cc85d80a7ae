# Register file pin edges

# The register file leaves M4 free for 0.076 um inside its pin edge, next to its own
# supply straps. Where the channel was crowded, the router changed layer on the first M5
# track inside the macro, and the M4 patch under that via shorted or crowded the straps.
# A narrow M5 obstruction on that track keeps every via on the track outside the pin.
# It is added after the power grid, so the grid is not cut around it, and the final
# report removes it with the other routing obstructions.
set master_name fakeregfile_128x64
set block_offset 0.048
set block_width 0.024

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m5 [[ord::get_db_tech] findLayer M5]
set offset [expr {round($block_offset * $dbu)}]
set width [expr {round($block_width * $dbu)}]

# Block the first M5 track inside each pin edge
set count 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne $master_name} {
    continue
  }
  set box [$inst getBBox]
  switch [$inst getOrient] {
    R0 {
      set x [expr {[$box xMin] + $offset}]
    }
    MY {
      set x [expr {[$box xMax] - $offset - $width}]
    }
    default {
      utl::error FLW 921 "[$inst getName] is turned [$inst getOrient], not R0 or MY."
    }
  }
  odb::dbObstruction_create $block $m5 $x [$box yMin] [expr {$x + $width}] [$box yMax]
  incr count
}

# Check that the unit has register files to guard
if {$count == 0} {
  utl::error FLW 922 "No $master_name macro to guard."
}
puts "Register file pin edges: $count M5 obstructions added"
