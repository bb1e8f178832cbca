# M108 against the original prefetch arbiter, small build
#
# A slice's held entry is read only through the grant, which goes only to a
# slice with a pending request, and every request loads its entry as it sets
# the pending flag. The held entries, the arbiter and the grant built from it
# are left unmatched, and the pending flags are amended into the partition of
# the request register, so the flags, the grant and the entries are proved
# together there. Both sides start from their own reset state (sim -w writes
# it as the initial value), and abc pdr finds the invariant.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_rr_arb.sv rtl/fabric/blh_fabric_prefetch.sv --top blh_fabric_prefetch
prep -top blh_fabric_prefetch
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_rr_arb.sv mutant/rtl/fabric/blh_fabric_prefetch.sv --top blh_fabric_prefetch
prep -top blh_fabric_prefetch
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[match *]
gold-nomatch *pending_entry_q
gold-nomatch *grant_entry
gold-nomatch *pending_grant
gold-nomatch *pending_take
gold-nomatch *u_arb.*

[partition *]
amend pending_q req_q

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
