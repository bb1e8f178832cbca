# M26 against the original clock controller, small build
#
# The extra loop pass writes one stage past the end of the enable pipeline.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/slice/blh_clk_ctrl.sv --top blh_clk_ctrl
prep -top blh_clk_ctrl
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv mutant/rtl/slice/blh_clk_ctrl.sv --top blh_clk_ctrl
prep -top blh_clk_ctrl
memory_map

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc
