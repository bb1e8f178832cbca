rtl/blh_pkg.sv
rtl/common/blh_sync.sv
rtl/common/blh_reset_sync.sv
rtl/common/blh_ram_1p.sv
rtl/common/blh_fifo.sv
rtl/access/blh_access_pkg.sv
rtl/access/blh_reg_decode.sv
rtl/access/blh_table_stage.sv
rtl/access/blh_regfile.sv
rtl/access/blh_apb_slave.sv
rtl/access/blh_tap_ctrl.sv
rtl/access/blh_tap_bridge.sv
rtl/access/blh_window_ram.sv
rtl/access/blh_crc32c.sv
rtl/access/blh_snapshot.sv
rtl/access/blh_access.sv
rtl/chk/blh_access_chk.sv
dv/unit/access/access_if.sv
dv/unit/access/access_tb_pkg.sv
dv/unit/access/tb_access.sv
