# M114 against the original window RAM block, small build
#
# The merge registers are read only while the merge flag is set, in the cycle
# after a partial-strobe write, and then they hold that write's address,
# strobes and data in both designs. They are left unmatched, and the merge
# flag, under both of its names (merge_q and the merge_busy output), is
# amended into the partitions of the RAM address and write data, so that it
# is no free cut there. The RAM is replaced by a wrapper that registers its
# ports, so the proof compares what both designs drive into the RAM in every
# cycle and cuts its read data. Both sides start from their own reset state (sim -w writes
# it as the initial value), and abc pdr finds the invariant.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/access/blh_access_pkg.sv dv/mutants/eqy/blh_ram_1p_ports.sv rtl/access/blh_window_ram.sv --top blh_window_ram
prep -top blh_window_ram
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/access/blh_access_pkg.sv dv/mutants/eqy/blh_ram_1p_ports.sv mutant/rtl/access/blh_window_ram.sv --top blh_window_ram
prep -top blh_window_ram
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[match *]
gold-nomatch *merge_partition_q
gold-nomatch *merge_index_q
gold-nomatch *merge_mask_q
gold-nomatch *merge_data_q

[collect *]
join ram_write_data
join ram_stored_data
join u_ram.write_data

[partition *]
amend merge_q ram_partition
amend merge_q ram_index
amend merge_q ram_write_data
amend merge_busy ram_partition
amend merge_busy ram_index
amend merge_busy ram_write_data

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
