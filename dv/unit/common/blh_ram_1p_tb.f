dv/unit/common/blh_ram_1p_lane.sv
dv/unit/common/blh_ram_1p_tb.sv
