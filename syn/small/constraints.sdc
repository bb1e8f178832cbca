# Small build top constraints

set clk_period 1667
set tck_period 20000

# Clock insertion at the top-level flops at the slow corner
set clk_insertion 250
set tck_insertion 80

source $::env(BLH_SYN_DIR)/ports.tcl

create_clock -name clk -period $clk_period [get_ports clk]
blh_port_budget clk $clk_insertion [blh_clk_inputs] [blh_clk_outputs]
blh_tap_constraints $tck_period $tck_insertion
