+incdir+dv/unit/common
dv/unit/common/blh_fifo_lane.sv
dv/unit/common/blh_fifo_tb.sv
