// Slice harness setup

  logic core_rst_n;
  logic guard_freeze;
  blh_slice_up_t slice_up;
  logic [NUM_CHAINS-1:0] part_scan_in;
  logic part_scan_en;
  logic [NUM_TP-1:0] part_tp_en;
  logic [NUM_DOMAINS-1:0] part_cg_en;
  logic part_clamp;
  logic part_reset_req;
  logic part_quiesce_req;
  logic [PART_W-1:0] part_index;

  `include "blh_formal_power_on.svh"

  // Tie the slice to one partition index, any of them. A register without a
  // reset value starts anywhere, so it is a free constant.
  always_ff @(posedge clk) begin
    part_index <= part_index;
  end

  blh_formal_slice dut (
      .clk                   (clk),
      .por_n                 (por_n),
      .rst_n                 (rst_n),
      .part_index            (part_index),
      .core_rst_n            (core_rst_n),
      .guard_freeze          (guard_freeze),
      .phase_ref             (phase_ref),
      .fabric_slice_snap_word(snap_word),
      .fabric_slice_glb_cfg  (glb_cfg),
      .fabric_slice_down     (slice_down),
      .slice_fabric_up       (slice_up),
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
