# Slice macro placement, small build

# The slices sit in two rows with a band for the central units between the
# rows and a channel between the columns. Slice 0 is in the lower left corner
# as hardened, and the others are mirrored into their corners, so that every
# slice turns its fabric edges (top and right as hardened) to the band and the
# channel, and its partition edges to the die boundary.
set edge_gap 10.0
set channel_width 30.0
set band_height 60.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

# Find the slices by their partition index
set slices {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [regexp {g_slice\[(\d+)\]} [$inst getName] -> partition]} {
    dict set slices $partition $inst
  }
}
if {[dict size $slices] != 4} {
  error "macros: expected 4 slice macros, found [dict size $slices]"
}
set master [[dict get $slices 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

# Check that the core holds both rows and columns with their gaps
if {$core_right - $core_left < 2 * ($edge_gap + $width) + $channel_width ||
    $core_top - $core_bottom < 2 * ($edge_gap + $height) + $band_height} {
  error "macros: core is too small for the slices"
}

# Place each slice by its corner
set left_x [expr {$core_left + $edge_gap}]
set right_x [expr {$core_right - $edge_gap - $width}]
set bottom_y [expr {$core_bottom + $edge_gap}]
set top_y [expr {$core_top - $edge_gap - $height}]
set corners [dict create \
  0 [list $left_x $bottom_y R0] \
  1 [list $right_x $bottom_y MY] \
  2 [list $left_x $top_y MX] \
  3 [list $right_x $top_y R180]]
foreach partition [lsort -integer [dict keys $slices]] {
  set inst [dict get $slices $partition]
  lassign [dict get $corners $partition] x y orientation
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  puts [format "macros: slice %d at (%.2f %.2f) to (%.2f %.2f), %s" $partition \
          [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
          [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}] \
          [$inst getOrient]]
}
