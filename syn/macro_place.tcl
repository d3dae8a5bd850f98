# Memory macros on the core edges

# Every memory macro of the PDK has its pins on one long edge, on M4. Macros are stacked in
# two columns on the left and right core edges with that edge turned toward the core, so no
# macro faces the pins of another and the pins escape on M4 over the standard cells. Where
# the macros do not fit in the two columns, the macro placer places them all instead.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set core_bottom [$core yMin]
set core_top [$core yMax]

# Keep the stacking gap clear of both macros' row halos, and put the pins on M4 tracks
set gap [expr {round(4.0 * $dbu)}]
set track [expr {round(0.048 * $dbu)}]

# Set the pin edge at a fixed offset to the M5 and M3 tracks, which repeat every 0.144 um.
# With an M5 track on the pins of an unmirrored macro the router left corner spacing faults
# against the macro's own M4 supply pins, while these two offsets routed clean.
set period [expr {round(0.144 * $dbu)}]
set edge_offset [dict create left [expr {round(0.044 * $dbu)}] right [expr {round(0.082 * $dbu)}]]

proc align_down {value period offset} {
  return [expr {$value - (($value - $offset) % $period + $period) % $period}]
}

# Collect the macros, tallest first
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$master getHeight] [$master getWidth] $inst]
  }
}
set macros [lsort -integer -decreasing -index 0 $macros]

# Fill the shorter column each time
set columns {left {} right {}}
set heights {left 0 right 0}
foreach macro $macros {
  lassign $macro height width inst
  set side [expr {[dict get $heights left] <= [dict get $heights right] ? "left" : "right"}]
  dict lappend columns $side $macro
  dict set heights $side [expr {[dict get $heights $side] + $height + $gap}]
}

set room [expr {$core_top - $core_bottom}]
if {[llength $macros] == 0} {
  puts "macro_place: no macros"
} elseif {max([dict get $heights left], [dict get $heights right]) - $gap > $room} {
  puts "macro_place: the macros do not fit in two edge columns, left to the macro placer"
} else {
  foreach side {left right} {
    set stack [expr {[dict get $heights $side] - $gap}]
    set y [expr {$core_bottom + ($room - $stack) / 2}]
    foreach macro [dict get $columns $side] {
      lassign $macro height width inst
      set y [expr {($y + $track - 1) / $track * $track}]
      # Mirror the left column so that its pin edge faces right
      if {$side eq "left"} {
        set edge [align_down [expr {$core_left + $width + $period - 1}] $period \
          [dict get $edge_offset left]]
        $inst setOrient MY
        $inst setLocation [expr {$edge - $width}] $y
      } else {
        set edge [align_down [expr {$core_right - $width}] $period \
          [dict get $edge_offset right]]
        $inst setOrient R0
        $inst setLocation $edge $y
      }
      $inst setPlacementStatus FIRM
      puts "macro_place: [$inst getName] at $side, [expr {double($y) / $dbu}] um"
      set y [expr {$y + $height + $gap}]
    }
  }
}
