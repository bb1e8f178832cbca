[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang rtl/common/blh_rr_arb.sv blh_rr_arb_formal.sv --top blh_rr_arb_formal -G N=16
prep -top blh_rr_arb_formal

[files]
rtl
dv/formal/blh_formal_reset_start.svh
dv/formal/blh_formal_watched.svh
dv/formal/rr_arb/blh_rr_arb_formal.sv
