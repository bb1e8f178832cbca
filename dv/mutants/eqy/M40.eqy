# M40 against the original snapshot engine, small build
#
# The read-done flag is read only while copying, and the capture state that
# always comes before the copy clears it. The flag is left unmatched, and the
# state register is amended into the read-issue partition, so both are proved
# together there. The active table RAM is replaced by a wrapper that
# registers its ports, so the proof compares what both designs drive into the
# RAM in every cycle and cuts its read data. Both sides start from their own
# reset state (sim -w writes it as the initial value), and abc pdr finds the
# invariant. Wide buses are joined into one partition each to keep the run
# short.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/access/blh_access_pkg.sv rtl/access/blh_crc32c.sv dv/mutants/eqy/blh_ram_1p_ports.sv rtl/access/blh_snapshot.sv --top blh_snapshot
prep -top blh_snapshot
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/access/blh_access_pkg.sv rtl/access/blh_crc32c.sv dv/mutants/eqy/blh_ram_1p_ports.sv mutant/rtl/access/blh_snapshot.sv --top blh_snapshot
prep -top blh_snapshot
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten

[match *]
gold-nomatch *reads_done_q

[collect *]
join access_fabric_table_rsp
join access_fabric_snap_word
join active_read_data
join header_q
join snap_word_d
join cfg_q
join u_active_ram.write_data
join u_crc.data
join u_crc.term_d
join u_crc.state_d
join u_crc.crc

[partition *]
amend state_q read_issue

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
