# Abort bound proof on the partition sequencer

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock off

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top blh_formal_abort_bound blh_build_pkg_formal.sv blh_pkg.sv blh_sync.sv blh_sync_hold.sv blh_reset_sync.sv blh_pipe.sv blh_reset_ctrl.sv blh_reach_stage.sv blh_part_guard.sv blh_part_seq.sv blh_formal_abort_bound.sv
prep -top blh_formal_abort_bound

[files]
dv/formal/blh_build_pkg_formal.sv
rtl/blh_pkg.sv
rtl/common/blh_sync.sv
rtl/common/blh_sync_hold.sv
rtl/common/blh_reset_sync.sv
rtl/common/blh_pipe.sv
rtl/common/blh_reset_ctrl.sv
rtl/fabric/blh_reach_stage.sv
rtl/slice/blh_part_guard.sv
rtl/slice/blh_part_seq.sv
dv/formal/blh_formal_phase_ref.svh
dv/formal/blh_formal_abort_rules.svh
dv/formal/blh_formal_power_on.svh
dv/formal/blh_formal_power_held.svh
dv/formal/blh_formal_reset_handshake.svh
dv/formal/blh_formal_seq_states.svh
dv/formal/blh_formal_warm_reset.svh
dv/formal/abort_bound/blh_formal_abort_bound.sv
