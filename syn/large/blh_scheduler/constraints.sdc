# Run scheduler block constraints, large build

set clk_period 1667

# Clock insertion of the hardened block at the slow corner
set clk_insertion 250

source $::env(BLH_SYN_DIR)/ports.tcl

create_clock -name clk -period $clk_period [get_ports clk]
blh_port_budget clk $clk_insertion [all_inputs -no_clocks] [all_outputs]
