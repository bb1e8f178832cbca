# M22 against the original compactor, with the MISR that reads it, small build
#
# The MISR reads the signature-end flag only together with the valid flag of
# the same stage, which stays low for two cycles after reset. Both stages of
# both flags, and the MISR update strobe, are left unmatched, so they and the
# MISR registers they feed are proved together by induction.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/slice/blh_compactor.sv rtl/slice/blh_misr.sv dv/mutants/eqy/blh_comp_misr_pair.sv --top blh_comp_misr_pair
prep -top blh_comp_misr_pair
flatten
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv mutant/rtl/slice/blh_compactor.sv rtl/slice/blh_misr.sv dv/mutants/eqy/blh_comp_misr_pair.sv --top blh_comp_misr_pair
prep -top blh_comp_misr_pair
flatten
memory_map

[match *]
gold-nomatch *sig_end_q0
gold-nomatch *sig_end_q1
gold-nomatch *sample_q0
gold-nomatch *valid_q1
gold-nomatch *comp_misr_lanes_q1*
gold-nomatch *update

# Prove the bits of each vector together, one proof per vector rather than per bit
[collect *]
join misr_seq_result
join comp_up_ate_out_q2
join misr.misr_seq_result
join misr.seq_misr_golden
join misr.lane_vector
join compactor.part_scan_out
join compactor.decomp_comp_mask
join compactor.cfg_chain_mask
join compactor.clk_comp_strobe
join compactor.comp_up_ate_out_q2
join compactor.lanes
join compactor.folded

# Induction first, then the sby strategy for what it leaves
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc
