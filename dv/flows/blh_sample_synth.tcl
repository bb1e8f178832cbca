# Sample partition synthesis for kyupy

yosys -import

set chains $::env(SAMPLE_NUM_CHAINS)
set length $::env(SAMPLE_CHAIN_LEN)
set netlist $::env(SAMPLE_NETLIST)
set model_dir [file normalize [file join [file dirname [info script]] .. models sample]]

set sources {}
foreach name {
  blh_tb_sample_pkg blh_tb_scan_cell blh_tb_sample_booth blh_tb_sample_square
  blh_tb_sample_sat32 blh_tb_sample_round blh_tb_sample_compare blh_tb_sample_core
} {
  lappend sources [file join $model_dir $name.sv]
}

# Elaborate with the scan cells kept as modules
read_slang -G NUM_CHAINS=$chains -G CHAIN_LEN=$length --top blh_tb_sample_core \
  --keep-hierarchy {*}$sources
hierarchy -top blh_tb_sample_core

# Map the core logic to simple gates; the scan cells stay a mux and a flop,
# because abc would otherwise merge the scan mux into the datapath
setattr -mod -set keep_hierarchy 1 blh_tb_scan_cell*
synth -top blh_tb_sample_core -flatten -noabc
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX blh_tb_sample_core
opt_clean
dfflegalize -cell {$_DFF_P_} x

# Flatten the scan cells into the gate netlist
setattr -mod -unset keep_hierarchy blh_tb_scan_cell*
flatten
hierarchy -top blh_tb_sample_core
opt_clean -purge

check -assert
tee -o [file rootname $netlist].stat stat
write_verilog -noattr -noexpr $netlist
