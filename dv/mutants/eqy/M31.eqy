# M31 against the original Diag, small build
#
# The extra loop pass reads one run-end bit past the end of each vector and
# writes defer flags past the end, which no flop holds.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/common/blh_rr_arb.sv rtl/diag/blh_diag.sv --top blh_diag
prep -top blh_diag
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/common/blh_rr_arb.sv mutant/rtl/diag/blh_diag.sv --top blh_diag
prep -top blh_diag
memory_map

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc
