# Small build top constraints

set clk_period 1667
set tck_period 20000

source $::env(BLH_SYN_DIR)/ports.tcl

create_clock -name clk -period $clk_period [get_ports clk]
blh_port_budget clk [blh_clk_inputs] [blh_clk_outputs]
blh_tap_constraints $tck_period
