# Flop-to-port check of one block netlist in OpenSTA

foreach lib $::env(BLH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BLH_NETLIST)
link_design $::env(BLH_TOP)

# Stop on a cell that no liberty file describes, because it would hide its cone
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell liberty_cell] eq "NULL"} {
    puts "cell [get_property $cell ref_name] of [get_full_name $cell] is in no liberty file"
    exit 1
  }
}

proc base {name} {
  regsub {\[.*} $name {}
}

proc is_port {object} {
  expr {[llength [get_ports -quiet [get_full_name $object]]] > 0}
}

proc passes_through {cell} {
  set lib_cell [get_property $cell liberty_cell]
  expr {[get_property $lib_cell is_buffer] || [get_property $lib_cell is_inverter]}
}

# Name what an endpoint pin does in its cell: an arc to an output marks a
# clear or preset pin, no arc at all a data pin
proc pin_role {pin} {
  if {[get_property $pin is_register_clock]} {
    return clock
  }
  foreach edge [get_timing_edges -from $pin] {
    if {[get_property [get_property $edge to_pin] direction] eq "output"} {
      return "clear or preset"
    }
  }
  return data
}

proc is_tie {cell} {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] eq "input"} {
      return 0
    }
  }
  return 1
}

# Report every cell of a cone that is neither an end cell nor a buffer or inverter
proc check_cone {cells ends what} {
  foreach cell $cells {
    set name [get_full_name $cell]
    if {$name eq "" || [lsearch -exact $ends $name] >= 0 || [passes_through $cell]} {
      continue
    }
    puts "FAIL $what [get_property $cell ref_name] $name"
  }
}

set skipped [concat $::env(BLH_SKIPPED) $::env(BLH_CLOCKS)]

# Inputs reach only flop data pins, resets only clear and preset pins
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $skipped [base $name]] >= 0} {
    continue
  }
  set want [expr {[lsearch -exact $::env(BLH_RESETS) [base $name]] >= 0 ? "clear or preset" : "data"}]
  set ends {}
  foreach pin [get_fanout -from $port -flat -trace_arcs all -endpoints_only] {
    if {[is_port $pin]} {
      puts "FAIL input $name reaches output [get_full_name $pin] without a flop"
      continue
    }
    set cell [get_cells -of_objects $pin]
    set role [pin_role $pin]
    if {$role ne $want} {
      puts "FAIL input $name reaches $role pin [get_full_name $pin] of [get_property $cell ref_name]"
    }
    lappend ends [get_full_name $cell]
  }
  check_cone [get_fanout -from $port -flat -trace_arcs all -only_cells] $ends "input $name reaches"
}

# Outputs come from a flop through buffers and inverters only
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $skipped [base $name]] >= 0} {
    continue
  }
  set ends {}
  set driven 0
  set cells [get_fanin -to $port -flat -trace_arcs all -only_cells]
  foreach cell $cells {
    if {[get_full_name $cell] ne "" && [is_tie $cell]} {
      lappend ends [get_full_name $cell]
      set driven 1
    }
  }

  # A cone without a start of its own names the port itself
  foreach pin [get_fanin -to $port -flat -trace_arcs all -startpoints_only] {
    if {[get_full_name $pin] eq $name} {
      continue
    }
    set driven 1
    if {[is_port $pin]} {
      puts "FAIL output $name comes from input [get_full_name $pin] without a flop"
      continue
    }
    lappend ends [get_full_name [get_cells -of_objects $pin]]
  }
  if {!$driven} {
    puts "FAIL output $name has no driver"
  }
  check_cone $cells $ends "output $name comes from"
}
puts "ports checked"
