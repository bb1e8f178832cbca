[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 80
multiclock on
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/blh_lbist_large.f blh_tap_bridge_formal.sv --top blh_tap_bridge_formal
read_verilog -formal blh_tap_clocks.v
prep -top blh_tap_clocks

[files]
rtl
dv/formal/tap_bridge/blh_tap_bridge_formal.sv
dv/formal/blh_formal_reset_ctrl.svh
dv/formal/tap_bridge/blh_tap_clocks.v
