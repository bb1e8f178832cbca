// Slice macro view for the small top

(* blackbox *)
module blh_slice
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              por_n,
    input  logic            [     PART_W-1:0] top_slice_part_index,
    input  logic                              reset_slice_guard_freeze,
    input  logic                              fabric_slice_phase_ref,
    input  blh_snap_word_t                    fabric_slice_snap_word,
    input  blh_glb_cfg_t                      fabric_slice_glb_cfg,
    input  blh_slice_down_t                   fabric_slice_down,
    output blh_slice_up_t                     slice_fabric_up,
    output logic            [ NUM_CHAINS-1:0] part_scan_in,
    input  logic            [ NUM_CHAINS-1:0] part_scan_out,
    output logic                              part_scan_en,
    output logic            [     NUM_TP-1:0] part_tp_en,
    output logic            [NUM_DOMAINS-1:0] part_cg_en,
    output logic                              part_clamp,
    output logic                              part_reset_req,
    input  logic                              part_reset_done,
    output logic                              part_quiesce_req,
    input  logic                              part_quiesce_ack
);

endmodule
