+incdir+dv/model
+incdir+dv/env
dv/model/blh_model_pkg.sv
-f dv/models/partition/partition.f
dv/tb/blh_apb_if.sv
dv/tb/blh_tap_if.sv
dv/tb/blh_sm_if.sv
dv/tb/blh_ate_if.sv
dv/tb/blh_part_if.sv
dv/env/blh_top_env_pkg.sv
dv/tb/blh_tb_top.sv
dv/tb/blh_rbb_server.c
