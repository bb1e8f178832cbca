# Slice pin sides

# Keep the partition pins on the left and bottom edges and the fabric pins on
# the top and right edges. The parent mirrors each slice so that its fabric
# edges face the central units and its partition edges face the die boundary.
proc blh_slice_ports {ports partition} {
  set selected {}
  foreach port $ports {
    set name [get_full_name $port]
    if {$name ne "clk" && [string match part_* $name] == $partition} {
      lappend selected $name
    }
  }
  return $selected
}

set_io_pin_constraint -pin_names [blh_slice_ports [all_inputs] 1] -region left:*
set_io_pin_constraint -pin_names [blh_slice_ports [all_outputs] 1] -region bottom:*
set_io_pin_constraint -pin_names [concat clk [blh_slice_ports [all_inputs] 0]] -region top:*
set_io_pin_constraint -pin_names [blh_slice_ports [all_outputs] 0] -region right:*
