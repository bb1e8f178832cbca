// ATE output credit proof

module blh_fabric_ate_formal
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input blh_ate_owner_t    [    NUM_GROUPS-1:0]              access_fabric_ate_owner,
    input blh_slice_status_t [NUM_PARTITIONS-1:0]              slice_status_free,
    input blh_ate_beat_t     [NUM_PARTITIONS-1:0]              slice_ate_out_free,
    input logic              [NUM_PARTITIONS-1:0]              slice_ate_in_credit_free,
    input logic              [    NUM_GROUPS-1:0]              ate_in_valid,
    input logic              [    NUM_GROUPS-1:0][GROUP_W-1:0] ate_in_data,
    input logic              [    NUM_GROUPS-1:0]              ate_out_ready
);

  localparam int unsigned P = NUM_PARTITIONS;
  // Slices driven from the free inputs. Beyond three the others stay idle,
  // which keeps the large build within the time of a CI run. An owner move
  // needs the two partitions involved and a third on another group.
  localparam int unsigned LIVE_PARTITIONS = (P > 3) ? 3 : P;
  localparam int unsigned G = NUM_GROUPS;
  localparam int unsigned DEPTH = ATE_FIFO_DEPTH;
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned COUNT_LOG2_MAX = $clog2(G);
  // Outstanding words carry a spare bit, so a count that leaves 0 to DEPTH in
  // either direction shows above DEPTH before it wraps
  localparam int unsigned OUTSTANDING_W = CREDIT_W + 1;
  // Cycles with every output group empty and no word sent, after which every
  // credit must be back
  localparam int unsigned QUIET_CYCLES = 1;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  blh_slice_status_t [P-1:0] slice_fabric_status;
  blh_ate_beat_t [P-1:0] slice_fabric_ate_out;
  logic [P-1:0] slice_fabric_ate_in_credit;
  blh_ate_beat_t [P-1:0] fabric_slice_ate_in;
  logic [P-1:0] fabric_slice_ate_out_credit;
  logic [G-1:0] ate_in_ready;
  logic [G-1:0] ate_out_valid;
  logic [G-1:0][GROUP_W-1:0] ate_out_data;

  logic past_valid_q;
  blh_ate_owner_t [G-1:0] owner_q;
  logic [P-1:0] busy_q;
  logic [P-1:0][GROUP_IDX_W-1:0] base_q;
  logic [P-1:0][1:0] count_log2_q;

  logic [P-1:0] send;
  logic [P-1:0][G-1:0] range;
  logic [P-1:0][G-1:0] named;
  logic [P-1:0] fed_q;
  logic [P-1:0][CREDIT_W-1:0] out_credits_q;
  logic [P-1:0][CREDIT_W:0] in_outstanding_q;
  logic [P-1:0][OUTSTANDING_W-1:0] out_outstanding_q;

  logic [G-1:0] expected_push;
  logic [G-1:0] pop;
  logic [G-1:0][DEPTH-1:0][PART_W-1:0] queue_q;
  logic [G-1:0][CREDIT_W-1:0] queue_count_q;
  logic [P-1:0][G-1:0][CREDIT_W-1:0] queued_from;

  logic quiet;
  logic [QUIET_W-1:0] quiet_q;

  logic [G-1:0] moved_q;
  logic [G-1:0][PART_W-1:0] moved_from_q;
  logic [P-1:0][G-1:0] last_range_q;
  logic [P-1:0] held_at_start_q;
  logic [P-1:0] queued_any;
  logic [P-1:0][OUTSTANDING_W-1:0] queued_most;
  logic cover_move;
  logic cover_regroup;

  logic [P-1:0][G-1:0] range_q;
  logic [P-1:0][G-1:0] named_q;
  logic [G-1:0] held;

  blh_fabric_ate u_ate (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .access_fabric_ate_owner    (access_fabric_ate_owner),
      .slice_fabric_status        (slice_fabric_status),
      .slice_fabric_ate_out       (slice_fabric_ate_out),
      .slice_fabric_ate_in_credit (slice_fabric_ate_in_credit),
      .fabric_slice_ate_in        (fabric_slice_ate_in),
      .fabric_slice_ate_out_credit(fabric_slice_ate_out_credit),
      .ate_in_valid               (ate_in_valid),
      .ate_in_ready               (ate_in_ready),
      .ate_in_data                (ate_in_data),
      .ate_out_valid              (ate_out_valid),
      .ate_out_ready              (ate_out_ready),
      .ate_out_data               (ate_out_data)
  );

  `include "blh_formal_reset_start.svh"

  // Drive the live slices and hold the others idle
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      if (p < LIVE_PARTITIONS) begin
        slice_fabric_status[p] = slice_status_free[p];
        slice_fabric_ate_out[p] = slice_ate_out_free[p];
        slice_fabric_ate_in_credit[p] = slice_ate_in_credit_free[p];
      end else begin
        slice_fabric_status[p] = '0;
        slice_fabric_ate_out[p] = '0;
        slice_fabric_ate_in_credit[p] = 1'b0;
      end
    end
  end

  // Keep the last cycle's owners and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      owner_q <= '0;
      busy_q <= '0;
      base_q <= '0;
      count_log2_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      owner_q <= access_fabric_ate_owner;
      for (int unsigned p = 0; p < P; p++) begin
        busy_q[p] <= slice_fabric_status[p].busy;
        base_q[p] <= slice_fabric_status[p].ate_group_base;
        count_log2_q[p] <= slice_fabric_status[p].ate_group_count_log2;
      end
    end
  end

  // Change an owner only while neither the partition it names nor the one it
  // replaces is busy
  always_comb begin
    if (rst_n && past_valid_q) begin
      for (int unsigned g = 0; g < G; g++) begin
        if (access_fabric_ate_owner[g] != owner_q[g]) begin
          assume (!slice_fabric_status[owner_q[g].partition].busy);
          assume (!slice_fabric_status[access_fabric_ate_owner[g].partition].busy);
        end
      end
    end
  end

  // Hold each slice's group range through its run, legal and aligned in ATE
  // mode
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      assume (!slice_fabric_status[p].ate_active || slice_fabric_status[p].busy);
      if (slice_fabric_status[p].ate_active) begin
        assume (int'(slice_fabric_status[p].ate_group_count_log2) <= int'(COUNT_LOG2_MAX));
        assume (int'(slice_fabric_status[p].ate_group_base) < int'(G));
        assume ((int'(slice_fabric_status[p].ate_group_base) %
                 (1 << slice_fabric_status[p].ate_group_count_log2)) == 0);
      end
      if (rst_n && past_valid_q && (busy_q[p] || slice_fabric_status[p].busy)) begin
        assume (slice_fabric_status[p].ate_group_base == base_q[p]);
        assume (slice_fabric_status[p].ate_group_count_log2 == count_log2_q[p]);
      end
    end
  end

  // Find the groups each slice's status names
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      send[p] = slice_fabric_ate_out[p].valid;
      for (int unsigned g = 0; g < G; g++) begin
        range[p][g] = (g >= int'(slice_fabric_status[p].ate_group_base)) &&
            (g < int'(slice_fabric_status[p].ate_group_base) +
             (1 << slice_fabric_status[p].ate_group_count_log2));
        named[p][g] = access_fabric_ate_owner[g].enable &&
            (access_fabric_ate_owner[g].partition == PART_W'(p));
      end
    end
  end

  // Note each slice that has taken an input word since it became busy. A
  // slice sends its first output word of a run only after a load shift,
  // which takes an input word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fed_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        fed_q[p] <= slice_fabric_status[p].busy && (fed_q[p] || fabric_slice_ate_in[p].valid);
      end
    end
  end

  // Send output words only while busy and fed, and only with a credit
  for (genvar p = 0; p < P; p++) begin : g_slice
    blh_formal_credits #(
        .DEPTH(DEPTH)
    ) out_credits (
        .clk      (clk),
        .rst_n    (rst_n),
        .started  (started_q),
        .send     (send[p]),
        .credit   (fabric_slice_ate_out_credit[p]),
        .credits_q(out_credits_q[p])
    );

    always_comb begin
      if (rst_n && send[p]) begin
        assume (slice_fabric_status[p].busy && fed_q[p]);
      end
    end
  end

  // Return input credits only for words received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_outstanding_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        in_outstanding_q[p] <= in_outstanding_q[p] + (CREDIT_W + 1)'(fabric_slice_ate_in[p].valid) -
            (CREDIT_W + 1)'(slice_fabric_ate_in_credit[p]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        if (in_outstanding_q[p] == '0) begin
          assume (!slice_fabric_ate_in_credit[p]);
        end
      end
    end
  end

  // Count output words each slice has sent and not had credited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_outstanding_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        out_outstanding_q[p] <= out_outstanding_q[p] + OUTSTANDING_W'(send[p]) -
            OUTSTANDING_W'(fabric_slice_ate_out_credit[p]);
      end
    end
  end

  // Expect a push into every group whose owner sent a word covering it
  always_comb begin
    for (int unsigned g = 0; g < G; g++) begin
      expected_push[g] = 1'b0;
      for (int unsigned p = 0; p < P; p++) begin
        if (send[p] && range[p][g] && named[p][g]) begin
          expected_push[g] = 1'b1;
        end
      end
      pop[g] = ate_out_valid[g] && ate_out_ready[g];
    end
  end

  // Queue the producer of every word each group holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      queue_count_q <= '0;
    end else begin
      for (int unsigned g = 0; g < G; g++) begin
        if (pop[g]) begin
          for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
            queue_q[g][i] <= queue_q[g][i+1];
          end
        end
        if (expected_push[g] && (int'(queue_count_q[g]) - int'(pop[g]) < int'(DEPTH))) begin
          queue_q[g][CREDIT_W'(queue_count_q[g]-CREDIT_W'(pop[g]))] <=
              access_fabric_ate_owner[g].partition;
        end
        queue_count_q[g] <= queue_count_q[g] + CREDIT_W'(expected_push[g]) - CREDIT_W'(pop[g]);
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      queued_any[p]  = 1'b0;
      queued_most[p] = '0;
      for (int unsigned g = 0; g < G; g++) begin
        queued_from[p][g] = '0;
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if ((p < LIVE_PARTITIONS) && (i < int'(queue_count_q[g])) &&
              (queue_q[g][i] == PART_W'(p))) begin
            queued_from[p][g] = queued_from[p][g] + 1'b1;
          end
        end
        queued_any[p] = queued_any[p] || (queued_from[p][g] != '0);
        if (OUTSTANDING_W'(queued_from[p][g]) > queued_most[p]) begin
          queued_most[p] = OUTSTANDING_W'(queued_from[p][g]);
        end
      end
    end
  end

  // Count the cycles since the last output word was queued or sent
  assign quiet = (ate_out_valid == '0) && (send == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= '0;
    end else if (int'(quiet_q) < int'(QUIET_CYCLES)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Push only with room, and queue every word in order
  for (genvar g = 0; g < G; g++) begin : g_group
    always_comb begin
      if (rst_n && started_q) begin
        ate_out_push_fits : assert (!u_ate.out_push[g] || u_ate.out_push_ready[g]);
        ate_out_push_expected : assert (u_ate.out_push[g] == expected_push[g]);
        ate_out_queue_matches : assert (ate_out_valid[g] == (queue_count_q[g] != '0));
      end
    end
  end

  // Every word a slice sends reaches every group of its range, and a credit
  // comes back only for the slice's own words once they have left every group
  // they went to
  for (genvar p = 0; p < P; p++) begin : g_credit
    always_comb begin
      if (rst_n && started_q) begin
        ate_out_word_pushed : assert (!send[p] || ((range[p] & ~named[p]) == '0));
        ate_out_outstanding_bounded : assert (out_outstanding_q[p] <= OUTSTANDING_W'(DEPTH));
        ate_out_credit_after_leave : assert (queued_most[p] <= out_outstanding_q[p]);
        ate_in_outstanding_bounded : assert (int'(in_outstanding_q[p]) <= int'(DEPTH));
      end
    end

    // Give back every credit once the groups have been empty and no word sent
    always_comb begin
      if (rst_n && started_q && (int'(quiet_q) >= int'(QUIET_CYCLES))) begin
        ate_out_credits_return : assert (out_outstanding_q[p] == '0);
      end
    end
  end

  // Find last cycle's ranges and owners, and the groups whose words have not
  // all been credited
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned g = 0; g < G; g++) begin
        range_q[p][g] = (g >= int'(base_q[p])) && (g < int'(base_q[p]) + (1 << count_log2_q[p]));
        named_q[p][g] = owner_q[g].enable && (owner_q[g].partition == PART_W'(p));
      end
    end
    for (int unsigned g = 0; g < G; g++) begin
      held[g] = (u_ate.out_count[g] != '0) || (u_ate.out_left_q[g] != '0);
    end
  end

  // Check the state that makes the proof inductive. A group that holds
  // words belongs to the group set of their one producer, and each of the
  // producer's uncredited words is either queued there or has left it.
  for (genvar g = 0; g < G; g++) begin : g_group_state
    logic [PART_W-1:0] producer;

    assign producer = u_ate.group_producer_q[g];

    always_comb begin
      if (rst_n && started_q) begin
        assert (int'(queue_count_q[g]) <= int'(DEPTH));
        assert (u_ate.out_count[g] == queue_count_q[g]);
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (i < int'(queue_count_q[g])) begin
            assert (queue_q[g][i] == producer);
          end
        end
        if (held[g]) begin
          assert (int'(producer) < int'(LIVE_PARTITIONS));
          assert (u_ate.slice_out_groups_q[producer][g]);
          assert (int'(queued_from[producer][g]) + int'(u_ate.out_left_q[g]) ==
                  int'(out_outstanding_q[producer]));
        end
      end
    end
  end

  // A slice's uncredited words share one group set, at most one of them has
  // left every group uncredited, and a fed slice owns its groups alone
  for (genvar p = 0; p < P; p++) begin : g_slice_state
    always_comb begin
      if (rst_n && started_q) begin
        assert (int'(out_credits_q[p]) + int'(out_outstanding_q[p]) == int'(DEPTH));
        assert (int'(in_outstanding_q[p]) + int'(u_ate.in_credit_q[p]) == int'(DEPTH));
        assert (int'(out_outstanding_q[p]) <= int'(queued_most[p]) + 1);
        if (out_outstanding_q[p] != '0) begin
          assert (u_ate.slice_out_groups_q[p] != '0);
          for (int unsigned g = 0; g < G; g++) begin
            if (u_ate.slice_out_groups_q[p][g]) begin
              assert (u_ate.group_producer_q[g] == PART_W'(p));
              assert (int'(queued_from[p][g]) + int'(u_ate.out_left_q[g]) ==
                      int'(out_outstanding_q[p]));
            end
          end
        end
        if (fed_q[p]) begin
          assert (busy_q[p]);
          assert (int'(count_log2_q[p]) <= int'(COUNT_LOG2_MAX));
          assert (int'(base_q[p]) < int'(G));
          assert ((int'(base_q[p]) % (1 << count_log2_q[p])) == 0);
          assert ((range_q[p] & ~named_q[p]) == '0);
          if (out_outstanding_q[p] != '0) begin
            assert (u_ate.slice_out_groups_q[p] == range_q[p]);
          end
          for (int unsigned g = 0; g < G; g++) begin
            if (range_q[p][g] && held[g]) begin
              assert (u_ate.group_producer_q[g] == PART_W'(p));
            end
          end
        end
      end
    end
  end

  // Note owner moves with words queued, and runs that start while the same
  // partition's earlier words are still queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= '0;
      moved_from_q <= '0;
      last_range_q <= '0;
      held_at_start_q <= '0;
    end else begin
      for (int unsigned g = 0; g < G; g++) begin
        if (past_valid_q && (access_fabric_ate_owner[g].partition != owner_q[g].partition) &&
            (queue_count_q[g] != '0)) begin
          moved_q[g] <= 1'b1;
          moved_from_q[g] <= owner_q[g].partition;
        end
      end
      for (int unsigned p = 0; p < P; p++) begin
        if (send[p]) begin
          last_range_q[p] <= range[p];
        end
        if (slice_fabric_status[p].busy && !busy_q[p]) begin
          held_at_start_q[p] <= queued_any[p] && (last_range_q[p] != range[p]);
        end
      end
    end
  end

  // See the credits run out, a new owner's word behind an owner move with
  // words queued, and a run on other groups than its partition's queued words
  always_comb begin
    cover_move = 1'b0;
    for (int unsigned g = 0; g < G; g++) begin
      cover_move = cover_move || (moved_q[g] && expected_push[g] &&
          (access_fabric_ate_owner[g].partition != moved_from_q[g]));
    end
    cover_regroup = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      cover_regroup = cover_regroup || (send[p] && held_at_start_q[p]);
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      cover (out_outstanding_q[0] == OUTSTANDING_W'(DEPTH));
      cover (cover_move);
      if (G > 1) begin
        cover (cover_regroup);
      end
    end
  end

endmodule
