# Return to mission mode proof

[tasks]
prove
prove_s2
prove_s3
cover

[options]
prove: mode prove
prove: depth 1
prove_s2: mode prove
prove_s2: depth 1
prove_s3: mode prove
prove_s3: depth 1
cover: mode cover
cover: depth 50
multiclock off

[engines]
prove: abc pdr
prove_s2: abc pdr
prove_s3: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --top blh_formal_release blh_build_pkg_formal.sv blh_pkg.sv blh_sync.sv blh_sync_hold.sv blh_reset_sync.sv blh_fifo.sv blh_pipe.sv blh_reset_ctrl.sv blh_reach_stage.sv blh_part_guard.sv blh_part_seq.sv blh_prpg.sv blh_decomp.sv blh_compactor.sv blh_misr.sv blh_clk_ctrl.sv blh_pat_seq.sv blh_slice.sv blh_formal_slice.sv blh_formal_release.sv
cover: read_slang --top blh_formal_release blh_build_pkg_formal.sv blh_pkg.sv blh_sync.sv blh_sync_hold.sv blh_reset_sync.sv blh_fifo.sv blh_pipe.sv blh_reset_ctrl.sv blh_reach_stage.sv blh_part_guard.sv blh_part_seq.sv blh_prpg.sv blh_decomp.sv blh_compactor.sv blh_misr.sv blh_clk_ctrl.sv blh_pat_seq.sv blh_slice.sv blh_formal_slice.sv blh_formal_release.sv
prove_s2: read_slang -D BLH_FABRIC_STAGES=2 --top blh_formal_release blh_build_pkg_formal.sv blh_pkg.sv blh_sync.sv blh_sync_hold.sv blh_reset_sync.sv blh_fifo.sv blh_pipe.sv blh_reset_ctrl.sv blh_reach_stage.sv blh_part_guard.sv blh_part_seq.sv blh_prpg.sv blh_decomp.sv blh_compactor.sv blh_misr.sv blh_clk_ctrl.sv blh_pat_seq.sv blh_slice.sv blh_formal_slice.sv blh_formal_release.sv
prove_s3: read_slang -D BLH_FABRIC_STAGES=3 --top blh_formal_release blh_build_pkg_formal.sv blh_pkg.sv blh_sync.sv blh_sync_hold.sv blh_reset_sync.sv blh_fifo.sv blh_pipe.sv blh_reset_ctrl.sv blh_reach_stage.sv blh_part_guard.sv blh_part_seq.sv blh_prpg.sv blh_decomp.sv blh_compactor.sv blh_misr.sv blh_clk_ctrl.sv blh_pat_seq.sv blh_slice.sv blh_formal_slice.sv blh_formal_release.sv
prep -top blh_formal_release

[files]
dv/formal/blh_build_pkg_formal.sv
rtl/blh_pkg.sv
rtl/common/blh_sync.sv
rtl/common/blh_sync_hold.sv
rtl/common/blh_reset_sync.sv
rtl/common/blh_fifo.sv
rtl/common/blh_pipe.sv
rtl/common/blh_reset_ctrl.sv
rtl/fabric/blh_reach_stage.sv
rtl/slice/blh_part_guard.sv
rtl/slice/blh_part_seq.sv
rtl/slice/blh_prpg.sv
rtl/slice/blh_decomp.sv
rtl/slice/blh_compactor.sv
rtl/slice/blh_misr.sv
rtl/slice/blh_clk_ctrl.sv
rtl/slice/blh_pat_seq.sv
rtl/slice/blh_slice.sv
dv/formal/blh_formal_slice.sv
dv/formal/blh_formal_warm_reset.svh
dv/formal/blh_formal_slice_common.svh
dv/formal/blh_formal_slice_inputs.svh
dv/formal/blh_formal_power_on.svh
dv/formal/blh_formal_power_held.svh
dv/formal/blh_formal_reset_handshake.svh
dv/formal/part_release/blh_formal_release.sv
