dv/unit/common/blh_reset_ctrl_lane.sv
dv/unit/common/blh_reset_ctrl_tb.sv
