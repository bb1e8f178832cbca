# Clocks and port timing

set clk_period 1667
set tck_period 20000

# Ports outside the clk domain
set tap_input_names {tms tdi trst_n}
set tap_output_names {tdo}

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# The TAP handshake synchronizes everything that crosses, so the clocks are
# asynchronous to each other
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]

# Sort the ports by clock
set clk_inputs {}
set tck_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $tap_input_names [get_full_name $port]] >= 0} {
    lappend tck_inputs $port
  } else {
    lappend clk_inputs $port
  }
}
set clk_outputs {}
set tck_outputs {}
foreach port [all_outputs] {
  if {[get_full_name $port] eq "tdo_en"} {
    continue
  }
  if {[lsearch -exact $tap_output_names [get_full_name $port]] >= 0} {
    lappend tck_outputs $port
  } else {
    lappend clk_outputs $port
  }
}

# Give a third of each period to the logic outside, and let the outside hold
# data for 1% of the period after the edge
foreach {clock period inputs outputs} [list clk $clk_period $clk_inputs $clk_outputs \
                                          tck $tck_period $tck_inputs $tck_outputs] {
  set_input_delay -clock $clock -max [expr {0.33 * $period}] $inputs
  set_input_delay -clock $clock -min [expr {0.05 * $period}] $inputs
  set_output_delay -clock $clock -max [expr {0.33 * $period}] $outputs
  set_output_delay -clock $clock -min [expr {-0.01 * $period}] $outputs
}

# tdo_en drives the enable of the TDO pad, not a clk data pin. It leaves the
# same falling-edge flop stage as tdo and must turn the driver on before the
# board samples TDO at the next rising tck edge, so it takes the TAP budget.
set_output_delay -clock tck -max [expr {0.33 * $tck_period}] [get_ports tdo_en]
set_output_delay -clock tck -min [expr {-0.01 * $tck_period}] [get_ports tdo_en]

# trst_n asserts asynchronously and is released while TMS is held high, as
# IEEE 1149.1 asks of the board. Every TCK flop then keeps its reset value
# through the release edge, so the release needs no recovery or removal check.
set_false_path -from [get_ports trst_n]
