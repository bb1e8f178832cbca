+incdir+dv/model
+incdir+dv/env
dv/model/blh_model_pkg.sv
dv/models/partition/blh_tb_part_pkg.sv
dv/models/partition/blh_tb_clock_gen.sv
dv/models/partition/blh_tb_clock_gate.sv
dv/models/partition/blh_tb_handshake.sv
dv/models/partition/blh_tb_fence.sv
dv/models/partition/blh_tb_reset_ctrl.sv
dv/models/partition/blh_tb_generic_part.sv
dv/models/partition/blh_tb_partition.sv
dv/models/partition/blh_tb_invariant_chk.sv
dv/tb/blh_apb_if.sv
dv/tb/blh_tap_if.sv
dv/tb/blh_sm_if.sv
dv/tb/blh_ate_if.sv
dv/tb/blh_part_if.sv
dv/env/blh_top_env_pkg.sv
dv/tb/blh_tb_top.sv
dv/tb/blh_rbb_server.c
