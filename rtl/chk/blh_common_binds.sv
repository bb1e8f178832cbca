// Checker binds for the common blocks

bind blh_fifo blh_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH($bits(data_t))
) fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

bind blh_reset_ctrl blh_reset_ctrl_chk #(
    .FREEZE_LEAD (FREEZE_LEAD),
    .FREEZE_TRAIL(FREEZE_TRAIL)
) reset_ctrl_chk (
    .clk          (clk),
    .por_n        (por_n),
    .rst_n        (rst_n),
    .guard_freeze (guard_freeze),
    .core_rst_n   (core_rst_n),
    .core_por_n   (core_por_n),
    .sequence_held((state_d == state_q) && !count_en)
);
