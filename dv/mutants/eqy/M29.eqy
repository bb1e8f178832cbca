# M29 against the original MISR, with the pattern sequencer that reads it, small build
#
# The rerun flag of a result is read only while the result is valid, and the
# valid flag is low after reset. Both result flags, and the fail-record push
# built from them, are left unmatched, so they and the registers that take the
# push are proved together by induction.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/slice/blh_pat_seq.sv rtl/slice/blh_misr.sv dv/mutants/eqy/blh_misr_seq_pair.sv --top blh_misr_seq_pair
prep -top blh_misr_seq_pair
flatten
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/common/blh_fifo.sv rtl/slice/blh_pat_seq.sv mutant/rtl/slice/blh_misr.sv dv/mutants/eqy/blh_misr_seq_pair.sv --top blh_misr_seq_pair
prep -top blh_misr_seq_pair
flatten
memory_map

[match *]
gold-nomatch *result_rerun_q3
gold-nomatch *result_valid_q3
gold-nomatch *misr_seq_result*
gold-nomatch *record_load
gold-nomatch *record_push_data*
gold-nomatch *record_fifo.push_valid
gold-nomatch *record_fifo.push_data*
gold-nomatch *record_fifo.push_fire

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc
