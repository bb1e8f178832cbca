// Slice under proof

module blh_formal_slice
  import blh_build_pkg::*;
  import blh_pkg::*;
#(
    parameter int unsigned PARTITION = 0
) (
    input  logic                              clk,
    input  logic                              por_n,
    input  logic                              rst_n,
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

  // Warm reset sequence as in the top level
  blh_reset_ctrl reset_ctrl (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .guard_freeze(guard_freeze),
      .core_rst_n  (core_rst_n)
  );

  // Only instance of the slice in the proofs
  blh_slice #(
      .PARTITION(PARTITION)
  ) slice (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .por_n                 (por_n),
      .guard_freeze          (guard_freeze),
      .phase_ref             (phase_ref),
      .fabric_slice_snap_word(fabric_slice_snap_word),
      .fabric_slice_glb_cfg  (fabric_slice_glb_cfg),
      .fabric_slice_down     (fabric_slice_down),
      .slice_fabric_up       (slice_fabric_up),
      .part_scan_in          (part_scan_in),
      .part_scan_out         (part_scan_out),
      .part_scan_en          (part_scan_en),
      .part_tp_en            (part_tp_en),
      .part_cg_en            (part_cg_en),
      .part_clamp            (part_clamp),
      .part_reset_req        (part_reset_req),
      .part_reset_done       (part_reset_done),
      .part_quiesce_req      (part_quiesce_req),
      .part_quiesce_ack      (part_quiesce_ack)
  );

endmodule
