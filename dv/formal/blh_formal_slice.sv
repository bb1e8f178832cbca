// Slice under proof

module blh_formal_slice
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                              clk,
    input  logic                              por_n,
    input  logic                              rst_n,
    input  logic            [     PART_W-1:0] part_index,
    output logic                              core_rst_n,
    output logic                              guard_freeze,
    input  logic                              phase_ref,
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

  logic core_por_n;
  logic fabric_reach_phase_ref;
  logic reach_slice_phase_ref;
  logic reach_slice_guard_freeze;

  `include "blh_formal_warm_reset.svh"

  // Register the phase reference at the fabric's slice port
  blh_pipe #(
      .STAGES(FABRIC_PORT_STAGES),
      .data_t(logic)
  ) phase_ref_pipe (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .pipe_in (phase_ref),
      .pipe_out(fabric_reach_phase_ref)
  );

  // Pass the freeze and the phase reference through the slice's reach stages
  // as the top level does. The slice takes the free fabric buses instead of
  // the staged ones, which covers every value the stages could hold.
  blh_reach_stage reach (
      .clk                     (clk),
      .por_n                   (core_por_n),
      .rst_n                   (core_rst_n),
      .fabric_reach_down       (fabric_slice_down),
      .reach_slice_down        (),
      .fabric_reach_snap_word  (fabric_slice_snap_word),
      .reach_slice_snap_word   (),
      .fabric_reach_glb_cfg    (fabric_slice_glb_cfg),
      .reach_slice_glb_cfg     (),
      .fabric_reach_phase_ref  (fabric_reach_phase_ref),
      .reach_slice_phase_ref   (reach_slice_phase_ref),
      .reset_reach_guard_freeze(guard_freeze),
      .reach_slice_guard_freeze(reach_slice_guard_freeze),
      .slice_reach_up          (slice_fabric_up),
      .reach_fabric_up         ()
  );

  // Only instance of the slice in the proofs
  blh_slice slice (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .por_n                   (por_n),
      .top_slice_part_index    (part_index),
      .reset_slice_guard_freeze(reach_slice_guard_freeze),
      .fabric_slice_phase_ref  (reach_slice_phase_ref),
      .fabric_slice_snap_word  (fabric_slice_snap_word),
      .fabric_slice_glb_cfg    (fabric_slice_glb_cfg),
      .fabric_slice_down       (fabric_slice_down),
      .slice_fabric_up         (slice_fabric_up),
      .part_scan_in            (part_scan_in),
      .part_scan_out           (part_scan_out),
      .part_scan_en            (part_scan_en),
      .part_tp_en              (part_tp_en),
      .part_cg_en              (part_cg_en),
      .part_clamp              (part_clamp),
      .part_reset_req          (part_reset_req),
      .part_reset_done         (part_reset_done),
      .part_quiesce_req        (part_quiesce_req),
      .part_quiesce_ack        (part_quiesce_ack)
  );

endmodule
