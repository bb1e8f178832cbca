# Macro placement, small build

# The slices sit in two rows with a band for the central units between the
# rows and a channel between the columns. Slice 0 is in the lower left corner
# as hardened, and the others are mirrored into their corners, so that every
# slice turns its fabric edges (top and right as hardened) to the band and the
# channel, and its partition edges to the die boundary.
set edge_gap 10.0
set channel_width 30.0
set band_height 70.0

source $::env(BLH_SYN_DIR)/macro_place.tcl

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
lassign [blh_size [dict get $slices 0]] width height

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
  blh_place [dict get $slices $partition] {*}[dict get $corners $partition]
}

# Place the RAMs at the two ends of the band with their pins, on the left
# edge as built, turned to the band
lassign [blh_size [dict get $rams shadow]] ram_width ram_height
set ram_y [expr {($bottom_y + $height + $top_y - $ram_height) / 2.0}]
blh_place [dict get $rams shadow] $left_x $ram_y MY
blh_place [dict get $rams active] [expr {$core_right - $edge_gap - $ram_width}] $ram_y R0
