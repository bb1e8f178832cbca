# M110 against the original record path, paired with the diagnostics unit
# that takes its output, small build
#
# The record register feeds only Diag, which registers it at its port and
# reads it from there only in a cycle whose valid flag is set. That flag
# follows a load of the record register by one cycle, and in that cycle both
# designs hold the same granted record. The mutant differs at the ports of
# blh_fabric_record alone, so the pair is compared instead, connected as in
# blh_lbist. The record and valid registers on both sides of the port, the
# log's push signals and the log interrupt flag that follows a push are left
# unmatched, so the valid flag and the record are proved together in every
# partition that reads them. Both sides start from their own reset state
# (sim -w writes it as the initial value), and abc pdr finds the invariant.
# The wide buses are joined into one partition each to keep the run short.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/common/blh_rr_arb.sv rtl/fabric/blh_fabric_record.sv rtl/diag/blh_diag.sv dv/mutants/eqy/blh_record_diag_pair.sv --top blh_record_diag_pair
prep -top blh_record_diag_pair
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/common/blh_rr_arb.sv mutant/rtl/fabric/blh_fabric_record.sv rtl/diag/blh_diag.sv dv/mutants/eqy/blh_record_diag_pair.sv --top blh_record_diag_pair
prep -top blh_record_diag_pair
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
flatten
memory_map

[match *]
gold-nomatch *out_record_q
gold-nomatch *out_valid_q
gold-nomatch *fabric_diag_record
gold-nomatch *fabric_diag_record_q
gold-nomatch *log_push
gold-nomatch *log_direct
gold-nomatch *u_log.push_valid
gold-nomatch *u_log.push_data
gold-nomatch *u_log.push_fire
gold-nomatch *irq_set

[collect *]
join slice_fabric_record
join slice_fabric_status
join record.slice_fabric_record
join record.slice_fabric_status
join record.hold_record_q
join diag.fabric_diag_status
join diag.fabric_diag_status_q
join diag.sched_diag_end
join diag.sched_diag_end_q
join diag.defer_end_q
join diag.end_event
join diag.part_result_q
join diag.u_log.pop_data
join diag.head_q
join diag_access_log
join diag.diag_access_log
join diag_access_result
join diag.diag_access_result
join sm_result
join diag.sm_result

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine abc pdr
