// Partition isolation proof

module blh_formal_isolation
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                             clk,
    input logic                             por_n,
    input logic                             rst_n,
    input logic                             phase_ref,
    input blh_snap_word_t                   snap_word,
    input blh_glb_cfg_t                     glb_cfg,
    input blh_slice_down_t                  slice_down,
    input logic            [NUM_CHAINS-1:0] part_scan_out,
    input logic                             part_reset_done,
    input logic                             part_quiesce_ack
);

  // Sequencer state codes as numbered in blh_part_seq
  localparam logic [3:0] SEQ_START = 4'd0;
  localparam logic [3:0] SEQ_IDLE = 4'd1;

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
  logic init_q = 1'b1;
  logic [PART_W-1:0] part_index;
  logic selected_q;
  logic snapshot_seen_q;
  logic warm_reset_seen_q;
  logic mission;

  // Start from a power-on reset
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!por_n);
    end
  end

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

  // Remember whether the scheduler ever started a run here, and whether a
  // warm reset followed a snapshot word for this partition
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      selected_q <= 1'b0;
      snapshot_seen_q <= 1'b0;
      warm_reset_seen_q <= 1'b0;
    end else begin
      if (slice_down.ctrl.start) begin
        selected_q <= 1'b1;
      end
      if (dut.slice.run_write) begin
        snapshot_seen_q <= 1'b1;
      end
      if (snapshot_seen_q && !dut.slice.slice_rst_n) begin
        warm_reset_seen_q <= 1'b1;
      end
    end
  end

  assign mission = !part_scan_en && part_tp_en == '0 && part_cg_en == '1 && !part_clamp
      && !part_reset_req && !part_quiesce_req && part_scan_in == '0;

  // Check the ports of a partition never started
  always_comb begin
    if (!init_q && !selected_q) begin
      assert (mission);
    end
  end

  // Strengthen the induction with the slice status
  always_comb begin
    if (!init_q && !selected_q) begin
      assert (!dut.slice.seq_status.busy);
      assert (!dut.slice.seq_status.out_of_service);
      assert (!dut.slice.seq_status.recovering);
      assert (!dut.slice.seq_status.faulted);
      assert (!dut.slice.guard_seq_end.valid);
      assert (!dut.slice.seq_unit_active);
      assert (dut.slice.part_seq.state_q == SEQ_START || dut.slice.part_seq.state_q == SEQ_IDLE);
    end
  end

  // Check that the slice takes the snapshot words of its own index only
  always_comb begin
    if (!init_q && dut.slice.snap_word_q.valid) begin
      assert (dut.slice.run_write == (dut.slice.snap_word_q.partition == part_index));
    end
  end

  // Show the premise is not empty and the ports can move
  always_comb begin
    if (!init_q) begin
      cover (!selected_q && warm_reset_seen_q && !dut.slice.guard_freeze_q);
      cover (selected_q && part_clamp);
    end
  end

endmodule
