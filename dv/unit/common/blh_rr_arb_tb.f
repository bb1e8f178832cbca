+incdir+dv/unit/common
dv/unit/common/blh_rr_arb_lane.sv
dv/unit/common/blh_rr_arb_tb.sv
