# Shared clock and port constraints

# Join hold budget, in ps. A join runs from a flop in one block to a flop in
# its neighbour, whose trees may differ by up to join_skew at either corner.
# The budget holds at zero slack on both sides: the driving block's outputs
# change no earlier than flop_clk_to_q plus join_share after its reference
# clock, which is what the receiving block's minimum input delay assumes
# after a tree up to join_skew later. Whatever the join still lacks is split
# between the two sides as join_share. The repair margin is a target on top
# of each side, never part of the budget. The clock-to-output is the shortest
# of the library's flops at the fast corner, and capture_hold the largest
# hold constraint of its flops there at the slews that a port flop sees.
set flop_clk_to_q 30
set join_skew 10
set capture_hold 5
set join_share [expr {max(0.0, ($capture_hold + $join_skew - $flop_clk_to_q) / 2.0)}]

set tap_input_names {tms tdi trst_n}
set tap_output_names {tdo tdo_en}

# Pick the clock pin that stands for the block's clock insertion: that of a
# flop driving one of the outputs, or else the first flop of the clock
proc blh_reference_pin {clock outputs} {
  set registers {}
  foreach pin [all_registers -rise_clock [get_clocks $clock] -clock_pins] {
    dict set registers [get_full_name $pin] $pin
  }
  if {[dict size $registers] == 0} {
    error "ports: no flop on clock $clock"
  }
  set ports {}
  foreach port $outputs {
    dict set ports [get_full_name $port] $port
  }
  foreach name [lsort -dictionary [dict keys $ports]] {
    foreach pin [get_fanin -to [dict get $ports $name] -startpoints_only -flat] {
      if {[dict exists $registers [get_full_name $pin]]} {
        return $pin
      }
    }
  }
  return [dict get $registers [lindex [lsort -dictionary [dict keys $registers]] 0]]
}

# Time the ports of one clock from the clock's arrival at a flop of the block,
# so both sides of a join are referred to the edge at their own flops at each
# corner. The maximum delay is a third of the period. The minimum input delay
# is the driving flop's clock-to-output and share less the skew allowance,
# and the minimum output delay asks for the clock-to-output and share, so a
# zero hold slack on each side closes the join. Before the clock tree is
# built the reference flop sees the ideal edge.
proc blh_port_budget {clock inputs outputs} {
  global flop_clk_to_q join_skew join_share
  set period [get_property [get_clocks $clock] period]
  set budget [expr {$period / 3.0}]
  set reference [blh_reference_pin $clock $outputs]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -reference_pin $reference -max $budget $inputs
    set_input_delay -clock $clock -reference_pin $reference \
      -min [expr {$flop_clk_to_q - $join_skew + $join_share}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -reference_pin $reference -max $budget $outputs
    set_output_delay -clock $clock -reference_pin $reference \
      -min [expr {-($flop_clk_to_q + $join_share)}] $outputs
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
proc blh_tap_constraints {tck_period} {
  global tap_input_names tap_output_names
  create_clock -name tck -period $tck_period [get_ports tck]
  blh_port_budget tck [get_ports $tap_input_names] [get_ports $tap_output_names]

  # tdo leaves a falling-edge flop and the board samples it at the next
  # rising edge, so its output delay stays on the rising edge of tck.
  # tdo_en leaves the same stage and drives the pad enable, which must be on
  # before that sample, so it takes the same budget rather than a clk one.

  # trst_n asserts asynchronously and is released while TMS is held high, as
  # IEEE 1149.1 asks of the board. Every TCK flop keeps its reset value
  # through the release edge, so the release needs no recovery or removal check.
  set_false_path -from [get_ports trst_n]

  # por_n reaches the TCK flops only asynchronously. It passes the central
  # power-on reset synchronizer on clk, which passes the assertion straight
  # on and releases from a clk flop, and then the TAP reset and the bridge's
  # core-state synchronizer. The release is asynchronous to tck however it
  # is timed, and every bridge flop on tck keeps its reset value over it or
  # is a synchronizer stage. Time none of it against tck.
  set_false_path -from [get_ports por_n] -to [get_clocks tck]

  # The TAP handshake carries bundled data between clk and tck. Bound every
  # crossing to one clk period of datapath, which the request synchronizer
  # gives before the data is sampled, and drop hold between the unrelated edges.
  set clk_period [get_property [get_clocks clk] period]
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk] $clk_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
}
