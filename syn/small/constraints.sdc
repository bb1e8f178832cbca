# Small build top constraints

set clk_period 1667
set tck_period 20000

# Clock insertion at the top-level flops at the slow corner. The tree of the
# whole small build is 7 to 8 buffers deep and reaches about 700 ps. An estimate of
# 250 ps left the input ports 450 ps short of hold and drew 7,000 hold buffers.
set clk_insertion 700
set tck_insertion 80

source $::env(BLH_SYN_DIR)/ports.tcl

create_clock -name clk -period $clk_period [get_ports clk]
blh_port_budget clk $clk_insertion [blh_clk_inputs] [blh_clk_outputs]
blh_tap_constraints $tck_period $tck_insertion
