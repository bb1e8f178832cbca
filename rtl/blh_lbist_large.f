rtl/build/large/blh_build_pkg.sv
rtl/blh_pkg.sv
rtl/common/blh_sync.sv
rtl/common/blh_reset_sync.sv
rtl/common/blh_reset_ctrl.sv
rtl/common/blh_pipe.sv
rtl/common/blh_fifo.sv
rtl/common/blh_rr_arb.sv
rtl/common/blh_ram_1p.sv
