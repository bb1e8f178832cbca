# Macro placement, large Access block

# Each side of the core holds a column of two macros with their pins, on the
# left edge as built, turned to the standard cells between the columns. The
# table RAMs sit at the bottom and the window RAM banks above them. The block
# pins are kept off the edges behind the columns and below them (see the
# config), so no port has to route around a macro.
set edge_gap 2.0
set column_gap 6.0

source $::env(BLH_SYN_DIR)/macro_place.tcl

# Find the table RAMs and the window RAM banks
set rams {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[string match *shadow_ram* $name]} {
    dict set rams shadow $inst
  } elseif {[string match *active_ram* $name]} {
    dict set rams active $inst
  } elseif {[regexp {window_ram.*bank\\?\[(\d)\\?\]} $name -> bank]} {
    dict set rams window$bank $inst
  }
}
foreach key {shadow active window0 window1} {
  if {![dict exists $rams $key]} {
    error "macros: $key RAM not found, found [dict keys $rams]"
  }
}

# Check that each column fits the core height
lassign [blh_size [dict get $rams shadow]] table_width table_height
lassign [blh_size [dict get $rams window0]] window_width window_height
set column_top [expr {$core_bottom + $edge_gap + $table_height + $column_gap + $window_height}]
if {$column_top > $core_top - $edge_gap} {
  error "macros: core is too low for a column of a table RAM and a window bank"
}

# Place the left column mirrored, so its pins face right
set bottom_y [expr {$core_bottom + $edge_gap}]
set window_y [expr {$bottom_y + $table_height + $column_gap}]
set left_x [expr {$core_left + $edge_gap}]
blh_place [dict get $rams shadow] $left_x $bottom_y MY
blh_place [dict get $rams window0] $left_x $window_y MY

# Place the right column as built, with its pins on the left
blh_place [dict get $rams active] [expr {$core_right - $edge_gap - $table_width}] $bottom_y R0
blh_place [dict get $rams window1] [expr {$core_right - $edge_gap - $window_width}] $window_y R0
