// Pattern sequencer drain proof on the slice

module blh_formal_pat_drain
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                             clk,
    input logic                             por_n,
    input logic                             rst_n,
    input blh_snap_word_t                   snap_word,
    input blh_glb_cfg_t                     glb_cfg,
    input blh_slice_down_t                  slice_down,
    input logic            [NUM_CHAINS-1:0] part_scan_out,
    input logic                             part_reset_done,
    input logic                             part_quiesce_ack
);

  // Pattern sequencer state codes as numbered in blh_pat_seq
  localparam logic [3:0] PAT_NORMAL_DRAIN = 4'd3;
  localparam logic [3:0] PAT_RERUN_DRAIN = 4'd6;

  logic core_rst_n;
  logic guard_freeze;
  logic phase_ref;
  blh_slice_up_t slice_up;
  logic [NUM_CHAINS-1:0] part_scan_in;
  logic part_scan_en;
  logic [NUM_TP-1:0] part_tp_en;
  logic [NUM_DOMAINS-1:0] part_cg_en;
  logic part_clamp;
  logic part_reset_req;
  logic part_quiesce_req;
  logic init_q = 1'b1;
  logic [PART_W-1:0] part_index;
  logic [1:0] phase_q;
  logic [3:0] pat_state;
  logic result_valid;
  logic drain_ready;
  logic draining;
  logic drained;

  // Start from a power-on reset
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (por_n == !init_q);
  end

  // Give phase_ref one cycle in every four, from any starting phase
  always_ff @(posedge clk) begin
    phase_q <= phase_q + 2'd1;
  end

  assign phase_ref = (phase_q == 2'd0);

  // Tie the slice to any partition index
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

  assign pat_state = dut.slice.pat_seq.state_q;
  assign result_valid = dut.slice.pat_seq.misr_seq_result_valid;
  assign drained = dut.slice.pat_seq.drained;

  // Drain condition without its result-valid term
  assign drain_ready = (dut.slice.pat_seq.settle_q == dut.slice.pat_seq.SETTLE_CYCLES)
      && (dut.slice.pat_seq.results_q == dut.slice.pat_seq.results_expected)
      && !dut.slice.pat_seq.record_head_valid && (dut.slice.pat_seq.record_reserved_q == '0)
      && dut.slice.pat_seq.record_credit_q;

  assign draining = (pat_state == PAT_NORMAL_DRAIN) || (pat_state == PAT_RERUN_DRAIN);

  // No MISR result is in its output stage once the rest of the drain holds
  always_comb begin
    if (!init_q) begin
      assert (!(drain_ready && result_valid));
    end
  end

  // Show both drains completing, and a result in the drain state
  always_comb begin
    if (!init_q) begin
      cover (pat_state == PAT_NORMAL_DRAIN && drained);
      cover (pat_state == PAT_RERUN_DRAIN && drained);
      cover (draining && result_valid);
    end
  end

endmodule
