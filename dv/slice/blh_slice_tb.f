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
-f dv/models/partition/partition.f
dv/slice/blh_slice_if.sv
dv/slice/blh_slice_tb_pkg.sv
dv/slice/blh_slice_tb.sv
