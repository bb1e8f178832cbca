# Shared clock and port constraints

# Shortest clock-to-output of a flop at the fast corner, the earliest that a
# flop in the neighbouring block can change a shared net
set flop_clk_to_q 25

set tap_input_names {tms tdi trst_n}
set tap_output_names {tdo tdo_en}

# Time the ports of one clock against a virtual clock that carries the
# block's own clock insertion as source latency. Both sides of a join are
# then referred to the edge at their flops, so hold at the ports is closed
# inside each block. The minimum output delay is negative because the
# neighbour's inputs assume the data holds for a clock-to-output after the edge.
# The slow-corner insertion also serves the fast corner, where it makes the
# output hold check conservative.
proc blh_port_budget {clock insertion inputs outputs} {
  global flop_clk_to_q
  set period [get_property [get_clocks $clock] period]
  set port_clock ${clock}_port
  create_clock -name $port_clock -period $period
  set_clock_latency -source $insertion [get_clocks $port_clock]
  set budget [expr {$period / 3.0}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $port_clock -max $budget $inputs
    set_input_delay -clock $port_clock -min $flop_clk_to_q $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $port_clock -max $budget $outputs
    set_output_delay -clock $port_clock -min [expr {-$flop_clk_to_q}] $outputs
  }
}

# Split the ports of a block that holds the TAP
proc blh_clk_inputs {} {
  global tap_input_names
  set ports {}
  foreach port [all_inputs -no_clocks] {
    if {[lsearch -exact $tap_input_names [get_full_name $port]] < 0} {
      lappend ports $port
    }
  }
  return $ports
}

proc blh_clk_outputs {} {
  global tap_output_names
  set ports {}
  foreach port [all_outputs] {
    if {[lsearch -exact $tap_output_names [get_full_name $port]] < 0} {
      lappend ports $port
    }
  }
  return $ports
}

# Clock and budget the TAP of a block that holds Access
proc blh_tap_constraints {tck_period tck_insertion} {
  global tap_input_names tap_output_names
  create_clock -name tck -period $tck_period [get_ports tck]
  blh_port_budget tck $tck_insertion [get_ports $tap_input_names] [get_ports $tap_output_names]

  # tdo leaves a falling-edge flop and the board samples it at the next
  # rising edge, so its output delay stays on the rising edge of tck.
  # tdo_en leaves the same stage and drives the pad enable, which must be on
  # before that sample, so it takes the same budget rather than a clk one.

  # trst_n asserts asynchronously and is released while TMS is held high, as
  # IEEE 1149.1 asks of the board. Every TCK flop keeps its reset value
  # through the release edge, so the release needs no recovery or removal check.
  set_false_path -from [get_ports trst_n]

  # The TAP handshake carries bundled data between clk and tck. Bound every
  # crossing to one clk period of datapath, which the request synchronizer
  # gives before the data is sampled, and drop hold between the unrelated edges.
  set clk_family [get_clocks {clk clk_port}]
  set tck_family [get_clocks {tck tck_port}]
  set clk_period [get_property [get_clocks clk] period]
  set_max_delay -ignore_clock_latency -from $clk_family -to $tck_family $clk_period
  set_max_delay -ignore_clock_latency -from $tck_family -to $clk_family $clk_period
  set_false_path -hold -from $clk_family -to $tck_family
  set_false_path -hold -from $tck_family -to $clk_family
}
