[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/blh_lbist_large.f blh_formal_credits.sv blh_formal_tracker.sv blh_fail_log_formal.sv --top blh_fail_log_formal
prep -top blh_fail_log_formal

[files]
rtl
dv/formal/blh_formal_credits.sv
dv/formal/blh_formal_reset_start.svh
dv/formal/blh_formal_tracker.sv
dv/formal/fail_log/blh_fail_log_formal.sv
