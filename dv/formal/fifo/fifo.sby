[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang rtl/common/blh_fifo.sv blh_formal_tracker.sv blh_fifo_formal.sv --top blh_fifo_formal -G DEPTH=16 -G WIDTH=149
prep -top blh_fifo_formal

[files]
rtl
dv/formal/blh_formal_reset_start.svh
dv/formal/blh_formal_tracker.sv
dv/formal/fifo/blh_fifo_formal.sv
