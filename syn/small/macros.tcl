# Macro placement, small build

# The slices sit in two rows with a band for the central units between the
# rows and a channel between the columns. Slice 0 is in the lower left corner
# as hardened, and the others are mirrored into their corners, so that every
# slice turns its fabric edges (top and right as hardened) to the band and the
# channel, and its partition edges to the die boundary.
set edge_gap 10.0
set channel_width 30.0
set band_height 70.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

# Find the slices by their partition index, and the table RAMs of Access
set slices {}
set rams {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[regexp {g_slice\\?\[(\d+)\\?\]} [$inst getName] -> partition]} {
    dict set slices $partition $inst
  } elseif {[string match *shadow_ram* [$inst getName]]} {
    dict set rams shadow $inst
  } elseif {[string match *active_ram* [$inst getName]]} {
    dict set rams active $inst
  }
}
if {[dict size $rams] != 2} {
  error "macros: expected the shadow and active RAMs, found [dict keys $rams]"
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
proc blh_place {inst x y orientation} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  puts [format "macros: %s at (%.2f %.2f) to (%.2f %.2f), %s" [$inst getName] \
          [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
          [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}] \
          [$inst getOrient]]
}

foreach partition [lsort -integer [dict keys $slices]] {
  blh_place [dict get $slices $partition] {*}[dict get $corners $partition]
}

# Place the RAMs at the two ends of the band with their pins, on the left
# edge as built, turned to the band
set ram_master [[dict get $rams shadow] getMaster]
set ram_width [expr {double([$ram_master getWidth]) / $dbu}]
set ram_height [expr {double([$ram_master getHeight]) / $dbu}]
set ram_y [expr {($bottom_y + $height + $top_y - $ram_height) / 2.0}]
blh_place [dict get $rams shadow] $left_x $ram_y MY
blh_place [dict get $rams active] [expr {$core_right - $edge_gap - $ram_width}] $ram_y R0
