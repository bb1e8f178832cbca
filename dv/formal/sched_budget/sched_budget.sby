[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/blh_lbist_small.f blh_sched_budget_formal.sv --top blh_sched_budget_formal
prep -top blh_sched_budget_formal

[files]
rtl
dv/formal/blh_formal_reset_start.svh
dv/formal/sched_budget/blh_sched_budget_formal.sv
