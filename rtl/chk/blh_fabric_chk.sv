// Slice fabric checker

module blh_fabric_chk
  import blh_build_pkg::*;
  import blh_pkg::*;
#(
    parameter int unsigned CREDIT_W = $clog2(ATE_FIFO_DEPTH + 1)
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input blh_slice_up_t   [NUM_PARTITIONS-1:0]                 slice_fabric_up,
    input blh_slice_down_t [NUM_PARTITIONS-1:0]                 fabric_slice_down,
    input blh_slice_up_t   [NUM_PARTITIONS-1:0]                 up_q,
    input logic                                                 record_valid,
    input logic                                                 diag_fabric_record_credit,
    input logic                                                 table_req_valid,
    input logic                                                 access_fabric_table_credit,
    input logic            [NUM_PARTITIONS-1:0]                 record_hold_valid,
    input logic            [        PART_W-1:0]                 record_out_partition,
    input logic            [NUM_PARTITIONS-1:0]                 record_flush,
    input logic            [NUM_PARTITIONS-1:0]                 prefetch_pending,
    input logic            [NUM_PARTITIONS-1:0][  CREDIT_W-1:0] ate_in_credit,
    input logic            [NUM_PARTITIONS-1:0]                 ate_out_credit,
    input logic            [    NUM_GROUPS-1:0]                 ate_out_valid,
    input logic            [    NUM_GROUPS-1:0]                 ate_out_ready,
    input logic            [    NUM_GROUPS-1:0][  CREDIT_W-1:0] ate_out_left,
    input logic            [    NUM_GROUPS-1:0]                 ate_out_left_take,
    input blh_ate_owner_t  [    NUM_GROUPS-1:0]                 ate_owner,
    input logic            [    NUM_GROUPS-1:0]                 ate_out_push,
    input logic            [    NUM_GROUPS-1:0]                 ate_out_push_ready,
    input logic            [    NUM_GROUPS-1:0][  CREDIT_W-1:0] ate_out_count,
    input logic            [    NUM_GROUPS-1:0][    PART_W-1:0] ate_group_producer,
    input logic            [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] ate_out_groups,
    input logic            [    NUM_GROUPS-1:0][  CREDIT_W-1:0] ate_in_count,
    input logic            [    NUM_GROUPS-1:0]                 ate_in_push,
    input logic            [    NUM_GROUPS-1:0]                 ate_in_pop,
    input logic            [    NUM_GROUPS-1:0]                 ate_in_pop_valid,
    input logic            [    NUM_GROUPS-1:0]                 ate_in_forward_pop,
    input logic            [    NUM_GROUPS-1:0]                 ate_group_run_end,
    input logic            [    NUM_GROUPS-1:0]                 ate_after_run,
    input logic            [    NUM_GROUPS-1:0]                 ate_after_run_end,
    input logic            [    NUM_GROUPS-1:0][  CREDIT_W-1:0] ate_in_drain_left
);

  localparam int unsigned COUNT_W = 32;

  // Cycles from an output word at the fabric's slice port until its credit
  // leaves that port, beyond the time the word spends in its output queue
  localparam int unsigned ATE_OUT_SETTLE = 2 * FABRIC_PORT_STAGES + 1;
  localparam int unsigned QUIET_W = $clog2(ATE_OUT_SETTLE + 1);
  localparam int unsigned TAG_IDX_W = $clog2(ATE_FIFO_DEPTH);

  logic reset_active;
  logic record_fire;
  logic ate_out_empty;
  logic ate_out_sent_any;
  logic [QUIET_W-1:0] ate_out_quiet_q;
  logic [NUM_GROUPS-1:0] ate_group_held;
  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] ate_out_range;
  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] ate_out_named;
  logic [NUM_PARTITIONS-1:0] ate_out_range_fits;
  logic [NUM_GROUPS-1:0] ate_out_expected_push;
  logic [NUM_GROUPS-1:0] ate_out_pop;
  logic [NUM_GROUPS-1:0][ATE_FIFO_DEPTH-1:0][PART_W-1:0] ate_out_tags_q;
  logic [NUM_GROUPS-1:0][TAG_IDX_W-1:0] ate_out_tag_head_q;
  logic [NUM_GROUPS-1:0][CREDIT_W-1:0] ate_out_tag_count_q;
  logic [NUM_GROUPS-1:0][PART_W-1:0] ate_out_head_tag;
  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0][CREDIT_W-1:0] ate_out_queued_q;
  logic [NUM_GROUPS-1:0] ate_out_tags_producer;
  logic [NUM_PARTITIONS-1:0][CREDIT_W-1:0] ate_out_queued_most;
  logic [COUNT_W-1:0] log_sent_q;
  logic [COUNT_W-1:0] log_credited_q;
  logic [COUNT_W-1:0] table_sent_q;
  logic [COUNT_W-1:0] table_credited_q;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign reset_active = !rst_n;
  assign record_fire  = record_valid;

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // Count records and table requests against the credits returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_sent_q <= '0;
      log_credited_q <= '0;
      table_sent_q <= '0;
      table_credited_q <= '0;
    end else begin
      log_sent_q <= log_sent_q + COUNT_W'(record_valid);
      log_credited_q <= log_credited_q + COUNT_W'(diag_fabric_record_credit);
      table_sent_q <= table_sent_q + COUNT_W'(table_req_valid);
      table_credited_q <= table_credited_q + COUNT_W'(access_fabric_table_credit);
    end
  end

  // Count quiet cycles of the slices' output words
  always_comb begin
    ate_out_empty = 1'b1;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      ate_out_empty = ate_out_empty && (ate_out_count[g] == '0);
      ate_group_held[g] = (ate_out_count[g] != '0) || (ate_out_left[g] != '0);
    end
    ate_out_sent_any = 1'b0;
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      ate_out_sent_any = ate_out_sent_any || slice_fabric_up[p].ate_out.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ate_out_quiet_q <= '0;
    end else if (ate_out_sent_any) begin
      ate_out_quiet_q <= '0;
    end else if (ate_out_quiet_q != QUIET_W'(ATE_OUT_SETTLE)) begin
      ate_out_quiet_q <= ate_out_quiet_q + 1'b1;
    end
  end

  // Find each slice's group range and the groups its word should enter
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      int base;
      int width;
      base = int'(up_q[p].status.ate_group_base);
      width = 1 << up_q[p].status.ate_group_count_log2;
      ate_out_range_fits[p] = base + width <= int'(NUM_GROUPS);
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        ate_out_range[p][g] = (int'(g) >= base) && (int'(g) < base + width);
        ate_out_named[p][g] = ate_owner[g].enable && (ate_owner[g].partition == PART_W'(p));
      end
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      ate_out_expected_push[g] = 1'b0;
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        ate_out_expected_push[g] = ate_out_expected_push[g] ||
            (up_q[p].ate_out.valid && ate_out_range[p][g] && ate_out_named[p][g]);
      end
      ate_out_pop[g] = ate_out_valid[g] && ate_out_ready[g];
    end
  end

  // Queue the producer of every word each output group holds in a ring, and
  // count each producer's words on each group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ate_out_tags_q <= '0;
      ate_out_tag_head_q <= '0;
      ate_out_tag_count_q <= '0;
      ate_out_queued_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        int unsigned tail;
        tail = int'(ate_out_tag_head_q[g]) + int'(ate_out_tag_count_q[g]);
        if (tail >= ATE_FIFO_DEPTH) tail = tail - ATE_FIFO_DEPTH;
        if (ate_out_expected_push[g]) begin
          ate_out_tags_q[g][tail] <= ate_owner[g].partition;
        end
        if (ate_out_pop[g]) begin
          ate_out_tag_head_q[g] <= (int'(ate_out_tag_head_q[g]) + 1 == ATE_FIFO_DEPTH) ?
              '0 : ate_out_tag_head_q[g] + 1'b1;
        end
        ate_out_tag_count_q[g] <= ate_out_tag_count_q[g] - CREDIT_W'(ate_out_pop[g]) +
            CREDIT_W'(ate_out_expected_push[g]);
        for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
          ate_out_queued_q[p][g] <= ate_out_queued_q[p][g] +
              CREDIT_W'(ate_out_expected_push[g] && (ate_owner[g].partition == PART_W'(p))) -
              CREDIT_W'(ate_out_pop[g] && (ate_out_head_tag[g] == PART_W'(p)));
        end
      end
    end
  end

  // Compare the queued tags with each group's producer, and find the most
  // words each slice has queued on one group
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      ate_out_head_tag[g] = ate_out_tags_q[g][ate_out_tag_head_q[g]];
      ate_out_tags_producer[g] =
          ate_out_queued_q[ate_group_producer[g]][g] == ate_out_tag_count_q[g];
    end
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      ate_out_queued_most[p] = '0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (ate_out_queued_q[p][g] > ate_out_queued_most[p]) begin
          ate_out_queued_most[p] = ate_out_queued_q[p][g];
        end
      end
    end
  end

  // Never more records or requests outstanding than the receiver holds
  log_credit_bounded :
  assert property (log_sent_q - log_credited_q <= COUNT_W'(LOG_DEPTH));

  table_credit_bounded :
  assert property (table_sent_q - table_credited_q <= COUNT_W'(TABLE_REQ_DEPTH));

  // ATE output FIFOs never overflow
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    ate_out_push_fits :
    assert property (ate_out_push[g] |-> ate_out_push_ready[g]);

    // Every word enters exactly the groups of its slice's range
    ate_out_push_expected :
    assert property (ate_out_push[g] == ate_out_expected_push[g]);

    // Each output queue holds the tagged words, all from its one producer
    ate_out_tags_fit :
    assert property (ate_out_expected_push[g] && !ate_out_pop[g] |->
        int'(ate_out_tag_count_q[g]) < int'(ATE_FIFO_DEPTH));

    ate_out_queue_matches :
    assert property (ate_out_valid[g] == (ate_out_tag_count_q[g] != '0) &&
        ate_out_count[g] == ate_out_tag_count_q[g] && ate_out_tags_producer[g]);

    ate_out_left_bounded :
    assert property (int'(ate_out_left[g]) <= int'(ATE_FIFO_DEPTH));

    // A group's count drops only for a word that has left it
    ate_out_take_has_word :
    assert property (ate_out_left_take[g] |-> ate_out_left[g] != '0);

    // A group never holds words of two producers
    ate_out_one_producer :
    assert property (ate_out_push[g] && ate_group_held[g] |->
        ate_owner[g].partition == ate_group_producer[g]);

    // Beats queued at the end of a run's shifts or of its exit are all
    // dropped, one per cycle, and every beat taken during the exit is dropped
    ate_in_end_drops_queue :
    assert property (ate_group_run_end[g] || ate_after_run_end[g] |=> ate_in_drain_left[g] == $past(
        ate_in_count[g] - CREDIT_W'(ate_in_pop[g]) + CREDIT_W'(ate_in_push[g])
    ));

    ate_in_drain_steps :
    assert property (ate_in_drain_left[g] != '0 && !ate_group_run_end[g] && !ate_after_run_end[g]
        |=> ate_in_drain_left[g] == $past(
        ate_in_drain_left[g]
    ) - 1'b1);

    ate_in_drain_has_beat :
    assert property (ate_in_drain_left[g] != '0 |-> ate_in_pop_valid[g]);

    ate_in_exit_drops :
    assert property (ate_after_run[g] && ate_in_pop_valid[g] |-> ate_in_pop[g]);

    // No stale beat reaches a slice
    ate_in_drain_not_forwarded :
    assert property (ate_in_drain_left[g] != '0 || ate_after_run[g] |-> !ate_in_forward_pop[g]);

    ate_in_end_not_forwarded :
    assert property (ate_group_run_end[g] |-> !ate_in_forward_pop[g]);

    ate_in_drained :
    cover property (ate_in_drain_left[g] != '0 && ate_in_pop_valid[g]);

    ate_in_exit_dropped :
    cover property (ate_after_run[g] && ate_in_pop_valid[g]);
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_slice
    logic [COUNT_W-1:0] record_sent_q;
    logic [COUNT_W-1:0] record_taken_q;
    logic [COUNT_W-1:0] record_issued_q;
    logic [COUNT_W-1:0] record_credited_q;
    logic [COUNT_W-1:0] ate_in_sent_q;
    logic [COUNT_W-1:0] ate_in_returned_q;
    logic [COUNT_W-1:0] ate_out_sent_q;
    logic [COUNT_W-1:0] ate_out_credited_q;
    logic [COUNT_W-1:0] ate_out_arrived_q;
    logic [COUNT_W-1:0] ate_out_released_q;
    logic record_taken;
    int record_inside;
    logic [NUM_GROUPS-1:0] ate_out_pushed;
    logic ate_out_own_held;

    assign record_taken = record_fire && (record_out_partition == PART_W'(p));
    assign record_inside = int'(record_hold_valid[p]) +
        int'(record_valid && (record_out_partition == PART_W'(p)));

    // Groups that take this slice's output word, and whether any group
    // still holds an earlier one
    always_comb begin
      ate_out_own_held = 1'b0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        ate_out_pushed[g] = ate_out_push[g] && (ate_owner[g].partition == PART_W'(p));
        ate_out_own_held = ate_out_own_held ||
            (ate_group_held[g] && (ate_group_producer[g] == PART_W'(p)));
      end
    end

    // Count transfers at both edges of the fabric
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_sent_q <= '0;
        record_taken_q <= '0;
        record_issued_q <= '0;
        record_credited_q <= '0;
        ate_in_sent_q <= '0;
        ate_in_returned_q <= '0;
        ate_out_sent_q <= '0;
        ate_out_credited_q <= '0;
        ate_out_arrived_q <= '0;
        ate_out_released_q <= '0;
      end else begin
        record_sent_q <= record_sent_q + COUNT_W'(up_q[p].record.valid);
        record_taken_q <= record_taken_q + COUNT_W'(record_taken) + COUNT_W'(record_flush[p]);
        record_issued_q <= record_issued_q + COUNT_W'(slice_fabric_up[p].record.valid);
        record_credited_q <= record_credited_q + COUNT_W'(fabric_slice_down[p].ctrl.record_credit);
        ate_in_sent_q <= ate_in_sent_q + COUNT_W'(fabric_slice_down[p].ate_in.valid);
        ate_in_returned_q <= ate_in_returned_q + COUNT_W'(slice_fabric_up[p].ate_in_credit);
        ate_out_sent_q <= ate_out_sent_q + COUNT_W'(slice_fabric_up[p].ate_out.valid);
        ate_out_credited_q <= ate_out_credited_q + COUNT_W'(fabric_slice_down[p].ate_out_credit);
        ate_out_arrived_q <= ate_out_arrived_q + COUNT_W'(up_q[p].ate_out.valid);
        ate_out_released_q <= ate_out_released_q + COUNT_W'(ate_out_credit[p]);
      end
    end

    // No record lost or duplicated inside the fabric
    record_conserved :
    assert property (int'(record_sent_q - record_taken_q) == record_inside);

    record_hold_free :
    assert property (up_q[p].record.valid |-> !record_hold_valid[p]);

    // Credits stay within their limits
    record_credit_bounded :
    assert property (record_issued_q - record_credited_q <= COUNT_W'(1));

    ate_in_credit_bounded :
    assert property (int'(ate_in_credit[p]) <= int'(ATE_FIFO_DEPTH));

    ate_in_outstanding_bounded :
    assert property (ate_in_sent_q - ate_in_returned_q <= COUNT_W'(ATE_FIFO_DEPTH));

    ate_out_outstanding_bounded :
    assert property (ate_out_sent_q - ate_out_credited_q <= COUNT_W'(ATE_FIFO_DEPTH));

    // Every credit is back once the output queues have drained
    ate_out_credits_return :
    assert property (ate_out_quiet_q == QUIET_W'(ATE_OUT_SETTLE) && $past(
        ate_out_empty, FABRIC_PORT_STAGES + 1
    ) |-> ate_out_sent_q == ate_out_credited_q);

    // Every output word enters every group of its slice's range, and words
    // still out on other groups keep a slice on its group set
    ate_out_word_pushed :
    assert property (up_q[p].ate_out.valid |-> ate_out_range_fits[p] &&
        (ate_out_range[p] & ~ate_out_named[p]) == '0 && ate_out_pushed == ate_out_range[p]);

    ate_out_one_group_set :
    assert property (up_q[p].ate_out.valid && ate_out_own_held |->
        ate_out_pushed == ate_out_groups[p]);

    // A credit leaves the channel groups only once no group still queues the
    // word it stands for. The count is signed, so a credit with no word out
    // fails as well.
    ate_out_credit_after_leave :
    assert property (int'(ate_out_queued_most[p]) <= int'(ate_out_arrived_q - ate_out_released_q));

    // Words reach a slice only while its ATE run is active
    ate_in_only_to_active :
    assert property (fabric_slice_down[p].ate_in.valid |-> $past(
        up_q[p].status.ate_active, FABRIC_PORT_STAGES
    ));

    // Status flops come out of reset showing the slice as not free
    status_not_free_after_reset :
    assert property ($rose(rst_n) |-> up_q[p].status.guarded && up_q[p].status.recovering);

    // At most one prefetch outstanding per slice
    prefetch_single :
    assert property (up_q[p].prefetch.valid |-> !prefetch_pending[p]);
  end

  // Corners worth seeing
  record_backpressured :
  cover property ((log_sent_q - log_credited_q == COUNT_W'(LOG_DEPTH)) && (record_hold_valid != '0));

endmodule

bind blh_fabric blh_fabric_chk fabric_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .slice_fabric_up           (slice_fabric_up),
    .fabric_slice_down         (fabric_slice_down),
    .up_q                      (up_q),
    .record_valid              (fabric_diag_record.valid),
    .diag_fabric_record_credit (diag_fabric_record_credit),
    .table_req_valid           (fabric_access_table_req.valid),
    .access_fabric_table_credit(access_fabric_table_credit),
    .record_hold_valid         (u_record.hold_valid_q),
    .record_out_partition      (u_record.out_partition_q),
    .record_flush              (u_record.hold_flush),
    .prefetch_pending          (u_prefetch.pending_q),
    .ate_in_credit             (u_ate.in_credit_q),
    .ate_out_credit            (ate_out_credit),
    .ate_out_valid             (ate_out_valid),
    .ate_out_ready             (ate_out_ready),
    .ate_out_left              (u_ate.out_left_q),
    .ate_out_left_take         (u_ate.out_left_take),
    .ate_owner                 (access_fabric_ate_owner_q),
    .ate_out_push              (u_ate.out_push),
    .ate_out_push_ready        (u_ate.out_push_ready),
    .ate_out_count             (u_ate.out_count),
    .ate_group_producer        (u_ate.group_producer_q),
    .ate_out_groups            (u_ate.slice_out_groups_q),
    .ate_in_count              (u_ate.in_count),
    .ate_in_push               (u_ate.in_push),
    .ate_in_pop                (u_ate.in_pop),
    .ate_in_pop_valid          (u_ate.in_pop_valid),
    .ate_in_forward_pop        (u_ate.forward_pop),
    .ate_group_run_end         (u_ate.group_run_end),
    .ate_after_run             (u_ate.after_run_q),
    .ate_after_run_end         (u_ate.after_run_end),
    .ate_in_drain_left         (u_ate.drain_left_q)
);
