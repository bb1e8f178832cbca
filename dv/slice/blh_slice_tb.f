+incdir+dv/model
+incdir+dv/slice
dv/model/blh_model_pkg.sv
dv/models/sample/blh_tb_sample_pkg.sv
dv/models/sample/blh_tb_scan_cell.sv
dv/models/sample/blh_tb_sample_booth.sv
dv/models/sample/blh_tb_sample_square.sv
dv/models/sample/blh_tb_sample_round.sv
dv/models/sample/blh_tb_sample_sat32.sv
dv/models/sample/blh_tb_sample_compare.sv
dv/models/sample/blh_tb_sample_core.sv
dv/models/sample/blh_tb_sample_mission.sv
dv/models/partition/blh_tb_part_pkg.sv
dv/models/partition/blh_tb_clock_gen.sv
dv/models/partition/blh_tb_clock_gate.sv
dv/models/partition/blh_tb_handshake.sv
dv/models/partition/blh_tb_fence.sv
dv/models/partition/blh_tb_reset_ctrl.sv
dv/models/partition/blh_tb_generic_part.sv
dv/models/partition/blh_tb_partition.sv
dv/models/partition/blh_tb_invariant_chk.sv
dv/slice/blh_slice_if.sv
dv/slice/blh_slice_tb_pkg.sv
dv/slice/blh_slice_tb.sv
