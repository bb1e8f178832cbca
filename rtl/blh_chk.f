rtl/chk/blh_fifo_chk.sv
rtl/chk/blh_reset_ctrl_chk.sv
rtl/chk/blh_common_binds.sv
