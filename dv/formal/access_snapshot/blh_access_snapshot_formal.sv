// Snapshot atomicity proof

module blh_access_snapshot_formal
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic [NUM_PARTITIONS-1:0] run_end,
    input logic [  TABLE_ADDR_W-1:0] watched,
    `include "blh_formal_access_inputs.svh"
);

  localparam int unsigned P = NUM_PARTITIONS;
  localparam int unsigned CFG_PADDED_W = RUN_CFG_WORDS * DATA_W;

  logic snap_pending_q;
  logic snap_tail_q;
  blh_snap_req_t snap_req_q;
  logic [PART_W-1:0] watched_partition;

  logic [P-1:0] running_q;
  logic [P-1:0] snapping_q;
  logic [PART_W-1:0] active_partition;
  logic capture;
  logic watched_capture_q;
  blh_table_entry_t shadow_entry_q;
  logic entry_valid_q;
  blh_table_entry_t entry_value_q;
  logic [1:0] watched_read_q;
  logic [1:0] read_running_q;
  logic [WIN_WORDS-1:0][DATA_W-1:0] row_q;
  logic [WIN_WORDS-1:0][DATA_W-1:0] row_now;
  logic [RUN_HEADER_W-1:0] header_expected;
  logic [CFG_PADDED_W-1:0] cfg_captured_q;
  logic copying;
  logic [WIN_IDX_W:0] absorbed;
  logic table_written_q;
  blh_access_pkg::blh_reg_decode_t apb_decode_expected;
  logic [2:0] PPROT;

  // Tie off the protection type
  assign PPROT = 3'b000;

  `include "blh_formal_access_common.svh"

  // Request snapshots as the scheduler does: held until taken, and never for
  // a partition whose run is still in progress. A request may stay one cycle
  // longer, as the scheduler sees the taken flag through its port register.
  // A partition is under snapshot from the cycle Access takes its request,
  // behind its own port register.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      snap_pending_q <= 1'b0;
      snap_tail_q <= 1'b0;
      snap_req_q <= '0;
      running_q <= '0;
      snapping_q <= '0;
    end else begin
      snap_pending_q <= sched_access_snap_req.valid && !access_sched_snap_taken && !snap_tail_q;
      snap_tail_q <= sched_access_snap_req.valid && access_sched_snap_taken;
      snap_req_q <= sched_access_snap_req;
      for (int unsigned p = 0; p < P; p++) begin
        if (u_access.sched_access_snap_req_q.valid && u_access.snap_ready &&
            (u_access.sched_access_snap_req_q.partition == PART_W'(p))) begin
          snapping_q[p] <= 1'b1;
        end else if (access_sched_snap_rsp.valid &&
                     (access_sched_snap_rsp.partition == PART_W'(p))) begin
          snapping_q[p] <= 1'b0;
        end
        if (access_sched_snap_rsp.valid && (access_sched_snap_rsp.partition == PART_W'(p)) &&
            (access_sched_snap_rsp.status == SNAP_OK)) begin
          running_q[p] <= 1'b1;
        end else if (run_end[p]) begin
          running_q[p] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (started_q && core_rst_n) begin
      if (snap_pending_q || (snap_tail_q && sched_access_snap_req.valid)) begin
        assume (sched_access_snap_req == snap_req_q);
      end
      if (sched_access_snap_req.valid && !snap_pending_q && !snap_tail_q) begin
        assume (!running_q[sched_access_snap_req.partition]);
        assume (!snapping_q[sched_access_snap_req.partition]);
      end
    end
  end

  `include "blh_formal_watched.svh"

  assign watched_partition = watched[TABLE_ADDR_W-1-:PART_W];
  assign active_partition = u_access.u_snapshot.active_addr[TABLE_ADDR_W-1-:PART_W];
  assign capture = (u_access.u_snapshot.state_q == 3'd1);

  // Remember the shadow entry as its snapshot starts, and what the active
  // table holds for it since
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      watched_capture_q <= 1'b0;
      shadow_entry_q <= '0;
      entry_valid_q <= 1'b0;
      entry_value_q <= '0;
    end else begin
      if (capture && (u_access.u_snapshot.partition_q == watched_partition)) begin
        watched_capture_q <= 1'b1;
        shadow_entry_q <= u_access.u_shadow_ram.g_array.storage_q[watched];
      end else if (!u_access.snap_busy) begin
        watched_capture_q <= 1'b0;
      end
      if (u_access.u_snapshot.active_enable && u_access.u_snapshot.active_write &&
          (u_access.u_snapshot.active_addr == watched)) begin
        entry_valid_q <= 1'b1;
        entry_value_q <= u_access.u_snapshot.copy_data_q2;
      end
    end
  end

  // Follow prefetch reads of the watched entry through their two stages
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      watched_read_q <= '0;
      read_running_q <= '0;
    end else begin
      watched_read_q <= {
        watched_read_q[0],
        u_access.table_req.valid && u_access.table_ready &&
            ({u_access.table_req.partition, u_access.table_req.entry} == watched)
      };
      read_running_q <= {read_running_q[0], running_q[watched_partition] && entry_valid_q};
    end
  end

  // The active table and the run registers of a partition change only by its
  // own snapshot, outside its run
  always_comb begin
    if (started_q && core_rst_n) begin
      if (u_access.u_snapshot.active_enable && u_access.u_snapshot.active_write) begin
        assert (u_access.snap_busy && (active_partition == u_access.snap_partition));
        assert (!running_q[active_partition]);
      end
      if (access_fabric_snap_word.valid) begin
        assert (!running_q[access_fabric_snap_word.partition]);
        assert (access_fabric_snap_word.partition == u_access.snap_partition);
        assert (access_fabric_snap_word.data ==
                cfg_captured_q[DATA_W*access_fabric_snap_word.index+:DATA_W]);
        assert (int'(access_fabric_snap_word.index) < RUN_CFG_WORDS);
      end
    end
  end

  // A snapshot copies the shadow entry as it stood at the start, which no
  // write can change until the copy ends
  always_comb begin
    if (started_q && core_rst_n && watched_capture_q) begin
      assert (u_access.u_shadow_ram.g_array.storage_q[watched] == shadow_entry_q);
      if (u_access.u_snapshot.active_enable && u_access.u_snapshot.active_write &&
          (u_access.u_snapshot.active_addr == watched)) begin
        assert (u_access.u_snapshot.copy_data_q2 == shadow_entry_q);
      end
    end
  end

  // A run reads back exactly what its snapshot wrote
  always_comb begin
    if (started_q && core_rst_n && watched_read_q[1] && read_running_q[1]) begin
      assert (access_fabric_table_rsp.valid);
      assert (access_fabric_table_rsp.data == entry_value_q);
    end
  end

  // Check the state that makes the proof inductive
  blh_reg_decode u_decode_check (
      .addr  (u_access.u_apb.addr_q),
      .decode(apb_decode_expected)
  );

  always_comb begin
    if (started_q && core_rst_n) begin
      if (u_access.snap_busy) begin
        assert (snapping_q == (P'(1) << u_access.snap_partition));
      end else if (!u_access.u_snapshot.snap_rsp_q.valid) begin
        assert (snapping_q == '0);
      end
      if (u_access.u_snapshot.snap_rsp_q.valid) begin
        assert (snapping_q == (P'(1) << u_access.u_snapshot.snap_rsp_q.partition));
        assert (!u_access.snap_busy);
      end
      assert ((running_q & snapping_q) == '0);
      assert (u_access.sched_access_snap_req_q == snap_req_q);
      if (snap_req_q.valid && u_access.u_snapshot.snap_rsp_q.valid) begin
        assert (snap_req_q.partition != u_access.u_snapshot.snap_rsp_q.partition);
      end
      if (snap_req_q.valid) begin
        assert (!running_q[snap_req_q.partition]);
        if (snapping_q[snap_req_q.partition]) begin
          assert (u_access.snap_busy && (snap_req_q.partition == u_access.snap_partition));
        end
      end
      if (snap_pending_q || snap_tail_q) begin
        assert (snap_req_q.valid && !(snap_pending_q && snap_tail_q));
      end
      if (snap_req_q.valid && u_access.snap_ready) begin
        assert (!running_q[snap_req_q.partition] && !snapping_q[snap_req_q.partition]);
      end
      if (snap_req_q.valid && u_access.snap_busy &&
          (snap_req_q.partition == u_access.snap_partition)) begin
        if (capture) begin
          assert (snap_pending_q && u_access.snap_taken_q);
        end else begin
          assert (u_access.u_snapshot.state_q == 3'd2 && !u_access.u_snapshot.words_done_q);
          assert (int'(u_access.u_snapshot.word_index_q) <= (snap_tail_q ? 0 : 1));
          assert (!snap_pending_q);
        end
      end
      if (u_access.snap_taken_q) begin
        assert (snap_req_q.valid && u_access.snap_busy &&
                (snap_req_q.partition == u_access.snap_partition));
      end
      if (snap_tail_q) begin
        assert (u_access.snap_busy && (snap_req_q.partition == u_access.snap_partition));
      end
      if (access_fabric_snap_word.valid) begin
        assert (u_access.snap_busy && !capture);
      end
      if (u_access.u_apb.pending_q || u_access.u_apb.issued_q) begin
        assert (u_access.u_apb.decode_q == apb_decode_expected);
        assert (in_transfer_q && u_access.u_apb.addr_q == addr_q);
        assert (u_access.u_apb.write_q == write_q && u_access.u_apb.strb_q == strb_q);
      end
      if (u_access.u_apb.pending_q) begin
        assert (!u_access.u_apb.issued_q);
      end
      if (u_access.u_apb.write_done_q) begin
        assert (u_access.u_apb.issued_q && u_access.u_apb.write_q);
      end
      if (u_access.u_regfile.read_valid_q1 && !u_access.u_regfile.read_tap_q1) begin
        assert (u_access.u_apb.issued_q && !u_access.u_apb.write_q && !u_access.u_apb.write_done_q);
      end
      if (u_access.u_regfile.read_rsp_q2.valid && !u_access.u_regfile.read_rsp_q2.tap) begin
        assert (u_access.u_apb.issued_q && !u_access.u_apb.write_q && !u_access.u_apb.write_done_q);
        assert (!(u_access.u_regfile.read_valid_q1 && !u_access.u_regfile.read_tap_q1));
      end
    end
  end

  always_comb begin
    if (started_q && entry_valid_q) begin
      assert (u_access.u_snapshot.u_active_ram.g_array.storage_q[watched] == entry_value_q);
    end
    if (started_q && core_rst_n) begin
      if (watched_read_q[0]) begin
        assert (u_access.u_snapshot.prefetch_valid_q1);
        assert ({u_access.u_snapshot.prefetch_partition_q1,
                 u_access.u_snapshot.prefetch_entry_q1} == watched);
        if (read_running_q[0]) begin
          assert (u_access.u_snapshot.active_read_data == entry_value_q);
        end
      end
      if (read_running_q[0] || read_running_q[1]) begin
        assert (entry_valid_q);
      end
    end
  end

  // Window words of the partition under snapshot as every read path sees them
  always_comb begin
    for (int unsigned index = 0; index < WIN_WORDS; index++) begin
      row_now[index] = u_access.u_window_ram.written_q[u_access.snap_partition][index] ?
          u_access.u_window_ram.u_ram.g_array.storage_q[{u_access.snap_partition,
                                                          WIN_IDX_W'(index)}] :
          WINDOW_RESETS[index];
    end
  end

  // Run words that the window held as the snapshot started
  always_ff @(posedge clk) begin
    if (capture) begin
      row_q <= row_now;
    end
  end

  always_comb begin
    header_expected = '0;
    for (int unsigned index = 0; index < WIN_EXPECTED_CRC; index++) begin
      header_expected = run_header_update(header_expected, WIN_IDX_W'(index), row_q[index]);
    end
    cfg_captured_q = CFG_PADDED_W'({row_q[WIN_WORDS-1:WIN_CHAIN_MASK], header_expected});
  end

  // Words the engine has taken in so far
  assign copying = u_access.snap_busy && !capture;
  assign absorbed = u_access.u_snapshot.word_valid_q1 ?
      (WIN_IDX_W + 1)'(u_access.u_snapshot.word_index_q1) :
      (WIN_IDX_W + 1)'(u_access.u_snapshot.word_index_q);

  // The window holds still while the snapshot reads it, and the engine's
  // kept words follow it
  always_comb begin
    if (started_q && core_rst_n) begin
      if (u_access.snap_busy) begin
        assert (!u_access.rf_window_enable);
      end
      if (!u_access.snap_busy) begin
        assert (!u_access.u_snapshot.word_valid_q1 && !u_access.u_snapshot.tail_done_q);
        assert (!u_access.u_snapshot.trailer_active_q);
      end
      if (capture) begin
        assert (!u_access.u_snapshot.word_valid_q1 && !u_access.u_snapshot.tail_done_q);
        assert (!u_access.u_snapshot.trailer_active_q);
      end
      if (copying) begin
        assert (row_now == row_q);
        assert (int'(u_access.u_snapshot.word_index_q) <= WIN_WORDS);
        assert (u_access.u_snapshot.words_done_q ==
                (int'(u_access.u_snapshot.word_index_q) == WIN_WORDS));
        if (u_access.u_snapshot.state_q != 3'd2) begin
          assert (u_access.u_snapshot.words_done_q);
        end
        if (u_access.u_snapshot.word_valid_q1) begin
          assert (int'(u_access.u_snapshot.word_index_q1) + 1 ==
                  int'(u_access.u_snapshot.word_index_q));
          assert (u_access.window_read_data == row_q[u_access.u_snapshot.word_index_q1]);
        end
        for (int unsigned index = 0; index < WIN_EXPECTED_CRC; index++) begin
          if (index < absorbed) begin
            assert (run_header_update(u_access.u_snapshot.header_q, WIN_IDX_W'(index),
                                      row_q[index]) == u_access.u_snapshot.header_q);
          end
        end
        assert (u_access.u_snapshot.intervals_known_q == (absorbed > 0));
        if (absorbed > WIN_ATE) begin
          assert (u_access.u_snapshot.ate_base_q == row_q[WIN_ATE][ATE_BASE_W-1:0]);
        end
        if (absorbed > WIN_EXPECTED_CRC) begin
          assert (u_access.u_snapshot.expected_q == row_q[WIN_EXPECTED_CRC]);
        end
        if (absorbed == WIN_EXPECTED_CRC + 1) begin
          assert (u_access.u_snapshot.carry_q == header_expected[RUN_HEADER_W-1-:RUN_CARRY_W]);
        end
        if (absorbed > WIN_EXPECTED_CRC + 1) begin
          assert (u_access.u_snapshot.carry_q == row_q[absorbed-1][DATA_W-1-:RUN_CARRY_W]);
        end
        if (u_access.u_snapshot.tail_done_q) begin
          assert (int'(absorbed) == WIN_WORDS && !u_access.u_snapshot.word_valid_q1);
          assert (!u_access.u_snapshot.trailer_active_q);
        end
        if (u_access.u_snapshot.trailer_active_q) begin
          assert (int'(absorbed) == WIN_WORDS && !u_access.u_snapshot.word_valid_q1);
          assert (int'(u_access.u_snapshot.trailer_index_q) >= 1);
          assert (int'(u_access.u_snapshot.trailer_index_q) < RUN_HEADER_WORDS);
        end
      end
    end
  end

  // See a snapshot copy an entry that a table write committed before it
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      table_written_q <= 1'b0;
    end else if (u_access.u_regfile.table_enable && u_access.u_regfile.table_write &&
                 (u_access.u_regfile.table_addr == watched)) begin
      table_written_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && core_rst_n) begin
      cover (table_written_q && watched_capture_q && u_access.u_snapshot.active_write &&
             (u_access.u_snapshot.active_addr == watched));
      cover (u_access.snap_busy && PSEL && PENABLE && PADDR[15] && !PREADY);
    end
  end

endmodule
