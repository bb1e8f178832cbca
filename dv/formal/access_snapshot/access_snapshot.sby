[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -f rtl/blh_lbist_small.f blh_formal_apb_master.sv blh_formal_credits.sv blh_access_snapshot_formal.sv --top blh_access_snapshot_formal
prep -top blh_access_snapshot_formal

[files]
rtl
dv/formal/access_snapshot/blh_access_snapshot_formal.sv
dv/formal/blh_formal_apb_master.sv
dv/formal/blh_formal_credits.sv
dv/formal/blh_formal_access_inputs.svh
dv/formal/blh_formal_reset_ctrl.svh
dv/formal/blh_formal_watched.svh
dv/formal/blh_formal_access_common.svh
