# M65 against the original diagnostics unit, small build
#
# With a zero drop sum the mutant adds zero to the drop counter, which is
# below saturation in every state, so every register is matched.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/common/blh_rr_arb.sv rtl/diag/blh_diag.sv --top blh_diag
prep -top blh_diag
flatten
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/common/blh_rr_arb.sv mutant/rtl/diag/blh_diag.sv --top blh_diag
prep -top blh_diag
flatten
memory_map

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc
