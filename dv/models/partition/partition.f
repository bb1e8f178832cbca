dv/models/partition/blh_tb_part_pkg.sv
dv/models/partition/blh_tb_clock_gen.sv
dv/models/partition/blh_tb_clock_gate.sv
dv/models/partition/blh_tb_handshake.sv
dv/models/partition/blh_tb_fence.sv
dv/models/partition/blh_tb_reset_ctrl.sv
dv/models/partition/blh_tb_generic_part.sv
dv/models/partition/blh_tb_partition.sv
dv/models/partition/blh_tb_invariant_chk.sv
