# M28 against the original scheduler, small build
#
# The extra loop pass reads one admission bit past the end of the vector.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_rr_arb.sv rtl/sched/blh_sched_select.sv rtl/sched/blh_scheduler.sv --top blh_scheduler
prep -top blh_scheduler
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_rr_arb.sv rtl/sched/blh_sched_select.sv mutant/rtl/sched/blh_scheduler.sv --top blh_scheduler
prep -top blh_scheduler
memory_map

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc
