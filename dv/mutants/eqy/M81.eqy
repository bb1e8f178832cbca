# M81 against the original selector, small build (N = 4, KEY_W = 5)
#
# A pointer of all ones masks nothing, so the first masked candidate is the
# first eligible one, as with the pointer at zero. Both sides start from their
# own reset state (sim -w writes it as the initial value), and the pointer and
# the picks built from it are left unmatched, so abc pdr finds the invariant.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/sched/blh_sched_select.sv --top blh_sched_select
prep -top blh_sched_select
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions mutant/rtl/sched/blh_sched_select.sv --top blh_sched_select
prep -top blh_sched_select
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[match *]
gold-nomatch *above_last_q
gold-nomatch *above_last
gold-nomatch *masked
gold-nomatch *first_masked
gold-nomatch *first_any

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
