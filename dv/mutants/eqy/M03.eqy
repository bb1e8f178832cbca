# M03 against the original pattern generator, small build
#
# The small build has exactly one channel group, so the loop never reaches the
# extra channel. In the large build that channel lies outside the owned width,
# which the fabric drives with zeros. This proof does not cover the large build.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/slice/blh_prpg.sv --top blh_prpg
prep -top blh_prpg
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv mutant/rtl/slice/blh_prpg.sv --top blh_prpg
prep -top blh_prpg
memory_map

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc
