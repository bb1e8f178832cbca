# Diagnosis block constraints, large build

set clk_period 1667

source $::env(BLH_SYN_DIR)/ports.tcl

create_clock -name clk -period $clk_period [get_ports clk]
blh_port_budget clk [all_inputs -no_clocks] [all_outputs]
