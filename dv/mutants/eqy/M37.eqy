# M37 against the original CRC unit, at its default width of one table entry
#
# The data term register is read only in the cycle after a valid load, and
# then it holds that load's term in both designs. The term register and the
# CRC update built from it are left unmatched, and the busy flag, which is the
# term's valid flag, is amended into the CRC state partition so that it is no
# free cut there. Both sides start from their own reset state (sim -w writes
# it as the initial value), which leaves the term register free, and abc pdr
# finds the invariant.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/access/blh_crc32c.sv --top blh_crc32c
prep -top blh_crc32c
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions mutant/rtl/access/blh_crc32c.sv --top blh_crc32c
prep -top blh_crc32c
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[match *]
gold-nomatch *term_q
gold-nomatch *term_valid_q
gold-nomatch *state_d

[partition *]
amend busy state_q

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
