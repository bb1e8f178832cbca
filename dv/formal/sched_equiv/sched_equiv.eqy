# Scheduler against an earlier revision of its sources
#
# The selector loads its mask above the pick only when it advances, where the
# earlier one loaded it every cycle. The mask is read only in the cycle after
# an advance, so the pointer sees the same value. The masks, the
# registered advances and the pointer bypass are left unmatched, and so is
# each advance with the names it has on the way, so that the valid pick inside
# the commit and hold decisions is no free cut in the selector's partitions.
# Both sides start from their own reset state (sim -w writes it as the initial
# value).

[gold]
read_slang -D SYNTHESIS --ignore-assertions gold/blh_build_pkg.sv gold/blh_pkg.sv gold/blh_pipe.sv gold/blh_rr_arb.sv gold/blh_sched_pkg.sv gold/blh_sched_select.sv gold/blh_sched_request.sv gold/blh_sched_budget.sv gold/blh_sched_admit.sv gold/blh_scheduler.sv --top blh_scheduler
prep -top blh_scheduler
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions gate/blh_build_pkg.sv gate/blh_pkg.sv gate/blh_pipe.sv gate/blh_rr_arb.sv gate/blh_sched_pkg.sv gate/blh_sched_select.sv gate/blh_sched_request.sv gate/blh_sched_budget.sv gate/blh_sched_admit.sv gate/blh_scheduler.sv --top blh_scheduler
prep -top blh_scheduler
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[match *]
gold-nomatch *above_pick_q
gold-nomatch *advance_q
gold-nomatch *above_last
gold-nomatch *advance
gold-nomatch *commit
gold-nomatch u_admit.pick_still_valid
gold-nomatch u_budget.hold_issue
gold-nomatch u_budget.hold_ready

# Induction first, then the sby strategy for what it leaves. The cost OR
# chains of the large build take minutes in sat and under a second in abc, so
# sat gets a time limit.
[strategy sat]
use sat
depth 4
timeout 20

[strategy sby]
use sby
depth 4
engine abc pdr
