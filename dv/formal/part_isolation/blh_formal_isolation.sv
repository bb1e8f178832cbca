// Partition isolation proof

module blh_formal_isolation
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic phase_ref,
    `include "blh_formal_slice_inputs.svh"
);

  `include "blh_formal_seq_states.svh"

  logic selected_q;
  logic snapshot_seen_q;
  logic warm_reset_seen_q;
  logic mission;

  `include "blh_formal_slice_common.svh"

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
