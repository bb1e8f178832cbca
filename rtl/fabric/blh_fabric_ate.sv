// ATE channel group routing

module blh_fabric_ate
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  blh_ate_owner_t    [    NUM_GROUPS-1:0]              access_fabric_ate_owner,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0]              slice_fabric_status,
    input  blh_ate_beat_t     [NUM_PARTITIONS-1:0]              slice_fabric_ate_out,
    input  logic              [NUM_PARTITIONS-1:0]              slice_fabric_ate_in_credit,
    output blh_ate_beat_t     [NUM_PARTITIONS-1:0]              fabric_slice_ate_in,
    output logic              [NUM_PARTITIONS-1:0]              fabric_slice_ate_out_credit,
    input  logic              [    NUM_GROUPS-1:0]              ate_in_valid,
    output logic              [    NUM_GROUPS-1:0]              ate_in_ready,
    input  logic              [    NUM_GROUPS-1:0][GROUP_W-1:0] ate_in_data,
    output logic              [    NUM_GROUPS-1:0]              ate_out_valid,
    input  logic              [    NUM_GROUPS-1:0]              ate_out_ready,
    output logic              [    NUM_GROUPS-1:0][GROUP_W-1:0] ate_out_data
);

  localparam int unsigned CREDIT_W = $clog2(ATE_FIFO_DEPTH + 1);
  localparam int unsigned SPAN_W = 3;
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(ATE_FIFO_DEPTH);

  logic ports_live_q;

  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] slice_owned;
  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] slice_named;
  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] slice_member;
  logic [NUM_PARTITIONS-1:0] slice_claim_ok;
  logic [NUM_PARTITIONS-1:0] slice_in_blocked;
  logic [NUM_PARTITIONS-1:0] slice_heads_ready;
  logic [NUM_PARTITIONS-1:0] slice_heads_live;
  logic [NUM_PARTITIONS-1:0] slice_in_fire;
  logic [NUM_PARTITIONS-1:0][NUM_CHANNELS-1:0] slice_in_word;
  logic [NUM_PARTITIONS-1:0][CREDIT_W-1:0] in_credit_q;

  logic [NUM_GROUPS-1:0] in_push_ready;
  logic [NUM_GROUPS-1:0] in_push;
  logic [NUM_GROUPS-1:0] in_pop_valid;
  logic [NUM_GROUPS-1:0] in_pop;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] in_head;

  logic [NUM_GROUPS-1:0] group_in_run;
  logic [NUM_GROUPS-1:0] group_in_run_q;
  logic [NUM_GROUPS-1:0] group_run_end;
  logic [NUM_GROUPS-1:0] group_busy;
  logic [NUM_GROUPS-1:0] after_run_q;
  logic [NUM_GROUPS-1:0] after_run_end;
  logic [NUM_GROUPS-1:0][CREDIT_W-1:0] drain_left_q;
  logic [NUM_GROUPS-1:0] draining;
  logic [NUM_GROUPS-1:0] drain_pop;
  logic [NUM_GROUPS-1:0] forward_pop;

  logic [NUM_GROUPS-1:0] out_push;
  logic [NUM_GROUPS-1:0] out_push_ready;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] out_push_data;
  logic [NUM_GROUPS-1:0] out_pop;
  logic [NUM_GROUPS-1:0][CREDIT_W-1:0] out_left_q;
  logic [NUM_GROUPS-1:0] out_left_any;
  logic [NUM_PARTITIONS-1:0] slice_out_credit;
  logic [NUM_GROUPS-1:0] out_left_take;
  logic [NUM_GROUPS-1:0][PART_W-1:0] group_producer_q;
  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] slice_produced;
  logic [NUM_PARTITIONS-1:0][NUM_GROUPS-1:0] slice_out_groups_q;
  logic [NUM_GROUPS-1:0] group_held;

  logic [NUM_GROUPS-1:0][CREDIT_W-1:0] in_count;
  logic [NUM_GROUPS-1:0][CREDIT_W-1:0] out_count;
  logic unused_counts;

  // Keep the input ports from taking beats until the reset has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_live_q <= 1'b0;
    end else begin
      ports_live_q <= 1'b1;
    end
  end

  // Groups each slice owns, and whether the owner registers agree
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        logic [SPAN_W-1:0] offset;
        offset = SPAN_W'(g) - SPAN_W'(slice_fabric_status[p].ate_group_base);
        slice_owned[p][g] = (SPAN_W'(g) >= SPAN_W'(slice_fabric_status[p].ate_group_base)) &&
            (offset < (SPAN_W'(1) << slice_fabric_status[p].ate_group_count_log2));
        slice_named[p][g] = access_fabric_ate_owner[g].enable &&
            (access_fabric_ate_owner[g].partition == PART_W'(p));
        slice_member[p][g] = slice_owned[p][g] && slice_named[p][g];
      end
      slice_claim_ok[p] = (slice_owned[p] != '0) && ((slice_owned[p] & ~slice_named[p]) == '0);
      slice_heads_ready[p] = (slice_owned[p] & ~in_pop_valid) == '0;
      slice_heads_live[p] = (slice_owned[p] & (draining | after_run_q)) == '0;
    end
  end

  // Input FIFO per group at the ports
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_in_fifo
    blh_fifo #(
        .DEPTH (ATE_FIFO_DEPTH),
        .data_t(logic [GROUP_W-1:0])
    ) u_in_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(ate_in_valid[g] && ports_live_q),
        .push_ready(in_push_ready[g]),
        .push_data (ate_in_data[g]),
        .pop_valid (in_pop_valid[g]),
        .pop_ready (in_pop[g]),
        .pop_data  (in_head[g]),
        .count     (in_count[g])
    );
  end

  assign ate_in_ready = ports_live_q ? in_push_ready : '0;
  assign in_push = ate_in_valid & ate_in_ready;

  // Forward one word to an active owner that has a credit, with a beat
  // waiting in every group it owns
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      slice_in_fire[p] = slice_fabric_status[p].ate_active && slice_claim_ok[p] &&
          !slice_in_blocked[p] && slice_heads_ready[p] && slice_heads_live[p] &&
          (in_credit_q[p] != '0);
      slice_in_word[p] = '0;
      for (int unsigned j = 0; j < NUM_GROUPS; j++) begin
        logic [SPAN_W-1:0] source;
        source = SPAN_W'(slice_fabric_status[p].ate_group_base) + SPAN_W'(j);
        if ((SPAN_W'(j) < (SPAN_W'(1) << slice_fabric_status[p].ate_group_count_log2)) &&
            (source < SPAN_W'(NUM_GROUPS))) begin
          slice_in_word[p][j*GROUP_W+:GROUP_W] = in_head[source[GROUP_IDX_W-1:0]];
        end
      end
      fabric_slice_ate_in[p] = '{valid: slice_in_fire[p], data: slice_in_word[p]};
    end
  end

  // Pop each group for the slice its owner register names
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic [PART_W-1:0] owner;
      owner = access_fabric_ate_owner[g].partition;
      forward_pop[g] = access_fabric_ate_owner[g].enable && slice_in_fire[owner] &&
          slice_owned[owner][g];
      group_in_run[g] = access_fabric_ate_owner[g].enable && slice_owned[owner][g] &&
          slice_fabric_status[owner].ate_active;
      group_busy[g] = access_fabric_ate_owner[g].enable && slice_owned[owner][g] &&
          slice_fabric_status[owner].busy;
    end
  end

  assign in_pop = forward_pop | drain_pop;

  // Find the end of the run that owns each group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_in_run_q <= '0;
    end else begin
      group_in_run_q <= group_in_run;
    end
  end

  assign group_run_end = group_in_run_q & ~group_in_run;

  // Track the exit of a run whose shifting has stopped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_run_q <= '0;
    end else begin
      after_run_q <= (after_run_q | group_run_end) & group_busy;
    end
  end

  assign after_run_end = after_run_q & ~group_busy;

  // Drop every beat a group holds or takes from the end of its run's shifts
  // until the run's done reaches the fabric, which is at least a cycle ahead
  // of sm_done. Beats of the aborted stream that a tester sends during the
  // exit are lost with the rest, and the next run starts from an empty
  // queue. Words already forwarded are dropped by the slice, which discards
  // input outside a run.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_in_drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_left_q[g] <= '0;
      end else if (group_run_end[g] || after_run_end[g]) begin
        drain_left_q[g] <= in_count[g] - CREDIT_W'(in_pop[g]) + CREDIT_W'(in_push[g]);
      end else if (drain_pop[g] && draining[g]) begin
        drain_left_q[g] <= drain_left_q[g] - 1'b1;
      end
    end
    assign draining[g]  = drain_left_q[g] != '0;
    assign drain_pop[g] = (draining[g] || after_run_q[g]) && in_pop_valid[g];
  end

  // Count input credits per slice
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_in_credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_credit_q[p] <= CREDIT_FULL;
      end else if (slice_in_fire[p] != slice_fabric_ate_in_credit[p]) begin
        in_credit_q[p] <= slice_in_fire[p] ? in_credit_q[p] - 1'b1 : in_credit_q[p] + 1'b1;
      end
    end
  end

  // Split each output word into the owner's groups
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic [PART_W-1:0] owner;
      logic [SPAN_W-1:0] offset;
      owner = access_fabric_ate_owner[g].partition;
      offset = SPAN_W'(g) - SPAN_W'(slice_fabric_status[owner].ate_group_base);
      out_push[g] = access_fabric_ate_owner[g].enable && slice_fabric_ate_out[owner].valid &&
          slice_owned[owner][g];
      out_push_data[g] = '0;
      for (int unsigned j = 0; j < NUM_GROUPS; j++) begin
        if (offset == SPAN_W'(j)) begin
          out_push_data[g] = slice_fabric_ate_out[owner].data[j*GROUP_W+:GROUP_W];
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_out_fifo
    blh_fifo #(
        .DEPTH (ATE_FIFO_DEPTH),
        .data_t(logic [GROUP_W-1:0])
    ) u_out_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(out_push[g]),
        .push_ready(out_push_ready[g]),
        .push_data (out_push_data[g]),
        .pop_valid (ate_out_valid[g]),
        .pop_ready (ate_out_ready[g]),
        .pop_data  (ate_out_data[g]),
        .count     (out_count[g])
    );
  end

  assign out_pop = ate_out_valid & ate_out_ready;

  // Count words that have left each group and are not yet credited
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_out_left
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_left_q[g] <= '0;
      end else if (out_pop[g] != out_left_take[g]) begin
        out_left_q[g] <= out_pop[g] ? out_left_q[g] + 1'b1 : out_left_q[g] - 1'b1;
      end
    end
    assign out_left_any[g] = out_left_q[g] != '0;
  end

  // Record the producer of each group's words and the groups of each
  // producer's last word
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_out_producer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_producer_q[g] <= '0;
      end else if (out_push[g]) begin
        group_producer_q[g] <= access_fabric_ate_owner[g].partition;
      end
    end
    assign group_held[g] = (out_count[g] != '0) || out_left_any[g];
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_out_groups
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_out_groups_q[p] <= '0;
      end else if (slice_fabric_ate_out[p].valid) begin
        slice_out_groups_q[p] <= slice_member[p];
      end
    end
  end

  // Find the groups whose words each slice produced
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        slice_produced[p][g] = group_producer_q[g] == PART_W'(p);
      end
    end
  end

  // Credit a word to its producer once it has left every group it went to
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      slice_out_credit[p] = (slice_out_groups_q[p] != '0) &&
          ((slice_out_groups_q[p] & ~(out_left_any & slice_produced[p])) == '0);
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      out_left_take[g] = 1'b0;
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        out_left_take[g] = out_left_take[g] || (slice_out_groups_q[p][g] && slice_out_credit[p]);
      end
    end
  end

  // Hold a run's input while its groups hold another partition's words, or
  // while its own partition's words are still out on another group set.
  // Crediting by producer assumes one producer per group and one group set
  // per producer, and a run produces no output before its first input word.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      logic set_moved;
      set_moved = slice_out_groups_q[p] != slice_owned[p];
      slice_in_blocked[p] = (group_held & slice_owned[p] & ~slice_produced[p]) != '0 ||
          (set_moved && (group_held & slice_produced[p]) != '0);
    end
  end

  assign fabric_slice_ate_out_credit = slice_out_credit;

  assign unused_counts = ^out_push_ready;

endmodule
