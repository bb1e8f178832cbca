// Free inputs of the slice harnesses

    input logic                             clk,
    input logic                             por_n,
    input logic                             rst_n,
    input blh_snap_word_t                   snap_word,
    input blh_glb_cfg_t                     glb_cfg,
    input blh_slice_down_t                  slice_down,
    input logic            [NUM_CHAINS-1:0] part_scan_out,
    input logic                             part_reset_done,
    input logic                             part_quiesce_ack
