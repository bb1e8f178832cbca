// Fail log order and drop count proof

module blh_fail_log_formal
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input blh_record_msg_t                        fabric_diag_record,
    input blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_diag_status,
    input blh_run_end_t                           sched_diag_end,
    input logic                                   sm_fault_ready,
    input logic                                   access_diag_log_pop,
    input blh_irq_t                               access_diag_irq_clear,
    input blh_irq_t                               access_diag_irq_enable,
    input logic                                   track_select
);

  localparam int unsigned P = NUM_PARTITIONS;
  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned DROP_W = 16;
  localparam int unsigned DROP_SUM_W = $clog2(P + 1);

  logic diag_fabric_record_credit;
  logic [P-1:0] diag_fabric_rerun_grant;
  logic [P-1:0] diag_sched_report_pending;
  logic [P-1:0] sm_done;
  logic [P-1:0][3:0] sm_result;
  logic sm_fault_valid;
  logic [PART_W-1:0] sm_fault_partition;
  logic [3:0] sm_fault_code;
  logic [3:0] sm_fault_interval;
  logic irq;
  blh_log_status_t diag_access_log;
  blh_irq_t diag_access_irq;
  blh_part_result_t [P-1:0] diag_access_result;

  logic [COUNT_W-1:0] credits_q;
  logic push_fire;
  logic pop_fire;
  logic tracking_q;
  blh_fail_record_t tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [PTR_W-1:0] tracked_slot;
  logic [DROP_SUM_W-1:0] drops_now;
  logic [DROP_SUM_W-1:0] drops_now_q;
  logic [DROP_SUM_W-1:0] drops_seen_q;
  logic [DROP_W:0] drop_total;
  logic [DROP_W-1:0] expected_dropped_q;

  blh_diag u_diag (
      .clk                      (clk),
      .por_n                    (rst_n),
      .rst_n                    (rst_n),
      .fabric_diag_record       (fabric_diag_record),
      .diag_fabric_record_credit(diag_fabric_record_credit),
      .fabric_diag_status       (fabric_diag_status),
      .diag_fabric_rerun_grant  (diag_fabric_rerun_grant),
      .sched_diag_end           (sched_diag_end),
      .diag_sched_report_pending(diag_sched_report_pending),
      .sm_done                  (sm_done),
      .sm_result                (sm_result),
      .sm_fault_valid           (sm_fault_valid),
      .sm_fault_ready           (sm_fault_ready),
      .sm_fault_partition       (sm_fault_partition),
      .sm_fault_code            (sm_fault_code),
      .sm_fault_interval        (sm_fault_interval),
      .irq                      (irq),
      .diag_access_log          (diag_access_log),
      .access_diag_log_pop      (access_diag_log_pop),
      .diag_access_irq          (diag_access_irq),
      .access_diag_irq_clear    (access_diag_irq_clear),
      .access_diag_irq_enable   (access_diag_irq_enable),
      .diag_access_result       (diag_access_result)
  );

  `include "blh_formal_reset_start.svh"

  // Send records only with a credit for a free log entry, as the fabric does
  blh_formal_credits #(
      .DEPTH(LOG_DEPTH)
  ) record_credits (
      .clk      (clk),
      .rst_n    (rst_n),
      .started  (started_q),
      .send     (fabric_diag_record.valid),
      .credit   (diag_fabric_record_credit),
      .credits_q(credits_q)
  );

  // Records enter and leave the log behind the port registers of Diag
  assign push_fire = u_diag.log_push;
  assign pop_fire  = u_diag.log_pop;

  // Follow one record into the log, chosen freely
  blh_formal_tracker #(
      .data_t (blh_fail_record_t),
      .COUNT_W(COUNT_W)
  ) tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_fire (push_fire),
      .pop_fire  (pop_fire),
      .select    (track_select),
      .push_data (u_diag.fabric_diag_record_q.record),
      .count     (COUNT_W'(diag_access_log.entries)),
      .tracking_q(tracking_q),
      .tracked_q (tracked_q),
      .ahead_q   (ahead_q)
  );

  // Records leave in arrival order, none lost, none repeated
  always_comb begin
    if (rst_n) begin
      if (tracking_q && pop_fire && (ahead_q == '0)) begin
        assert (diag_access_log.record == tracked_q);
      end
      if (tracking_q) begin
        assert (ahead_q < COUNT_W'(diag_access_log.entries));
      end
      assert (int'(diag_access_log.entries) <= int'(LOG_DEPTH));
      assert (diag_access_log.not_empty == (diag_access_log.entries != '0));
      assert (int'(credits_q) + int'(diag_access_log.entries) +
              int'(u_diag.fabric_diag_record_q.valid) + int'(u_diag.record_credit_q) ==
              int'(LOG_DEPTH));
    end
  end

  // Recount the drops, saturating like the register
  always_comb begin
    drops_now = '0;
    for (int unsigned p = 0; p < P; p++) begin
      drops_now = drops_now + DROP_SUM_W'(fabric_diag_status[p].record_dropped);
    end
  end

  assign drop_total = {1'b0, expected_dropped_q} + (DROP_W + 1)'(drops_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_now_q <= '0;
      drops_seen_q <= '0;
      expected_dropped_q <= '0;
    end else begin
      drops_now_q <= drops_now;
      drops_seen_q <= drops_now_q;
      expected_dropped_q <= drop_total[DROP_W] ? '1 : drop_total[DROP_W-1:0];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (diag_access_log.dropped == expected_dropped_q);
    end
  end

  // Check the state that makes the proof inductive
  assign tracked_slot = u_diag.u_log.read_ptr_q + PTR_W'(ahead_q - 1'b1);

  always_comb begin
    if (rst_n) begin
      assert (PTR_W'(u_diag.u_log.write_ptr_q - u_diag.u_log.read_ptr_q) ==
              PTR_W'(u_diag.u_log.count_q));
      assert (int'(diag_access_log.entries) == int'(u_diag.u_log.count_q) +
              int'(u_diag.head_valid_q));
      if (!u_diag.head_valid_q) begin
        assert (u_diag.u_log.count_q == '0);
      end
      assert (u_diag.drop_sum_q == drops_seen_q);
      assert (DROP_SUM_W'($countones(u_diag.record_dropped)) == drops_now_q);
      if (tracking_q && (ahead_q == '0)) begin
        assert (u_diag.head_valid_q && (u_diag.head_q == tracked_q));
      end
      if (tracking_q && (ahead_q != '0)) begin
        assert (u_diag.head_valid_q && (u_diag.u_log.storage_q[tracked_slot] == tracked_q));
      end
    end
  end

  // See the credits run out, the tracked record leave a full log, and two
  // drops in one cycle
  always_comb begin
    if (rst_n) begin
      cover (credits_q == '0);
      cover (tracking_q && pop_fire && (ahead_q == '0) &&
             (int'(diag_access_log.entries) == int'(LOG_DEPTH)));
      cover ((drops_seen_q > 1) && (expected_dropped_q != '0));
    end
  end

endmodule
