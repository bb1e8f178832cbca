# M56 against the original reset controller
#
# The counter is read only in the freeze and thaw states, and every state
# change clears it, so counting in the other states changes nothing. Both
# sides start from their own reset state (sim -w writes it as the initial
# value). The counter and the state register are left unmatched, so they are
# proved together and abc pdr finds the invariant.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/common/blh_sync.sv rtl/common/blh_sync_hold.sv rtl/common/blh_reset_sync.sv rtl/common/blh_reset_ctrl.sv --top blh_reset_ctrl
prep -top blh_reset_ctrl
flatten
async2sync
sim -clock clk -resetn por_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/common/blh_sync.sv rtl/common/blh_sync_hold.sv rtl/common/blh_reset_sync.sv mutant/rtl/common/blh_reset_ctrl.sv --top blh_reset_ctrl
prep -top blh_reset_ctrl
flatten
async2sync
sim -clock clk -resetn por_n -rstlen 1 -n 1 -w

[match *]
gold-nomatch *count_q
gold-nomatch *state_q
gold-nomatch *state_d
gold-nomatch *count_en

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
