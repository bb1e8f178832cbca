// Diagnosis and fail log

module blh_diag
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        por_n,
    input  logic                                        rst_n,
    input  blh_record_msg_t                             fabric_diag_record,
    output logic                                        diag_fabric_record_credit,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0]      fabric_diag_status,
    output logic              [NUM_PARTITIONS-1:0]      diag_fabric_rerun_grant,
    input  blh_run_end_t                                sched_diag_end,
    output logic              [NUM_PARTITIONS-1:0]      diag_sched_report_pending,
    output logic              [NUM_PARTITIONS-1:0]      sm_done,
    output logic              [NUM_PARTITIONS-1:0][3:0] sm_result,
    output logic                                        sm_fault_valid,
    input  logic                                        sm_fault_ready,
    output logic              [        PART_W-1:0]      sm_fault_partition,
    output logic              [               3:0]      sm_fault_code,
    output logic              [               3:0]      sm_fault_interval,
    output logic                                        irq,
    output blh_log_status_t                             diag_access_log,
    input  logic                                        access_diag_log_pop,
    output blh_irq_t                                    diag_access_irq,
    input  blh_irq_t                                    access_diag_irq_clear,
    input  blh_irq_t                                    access_diag_irq_enable,
    output blh_part_result_t  [NUM_PARTITIONS-1:0]      diag_access_result
);

  localparam int unsigned P = NUM_PARTITIONS;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned DROP_W = 16;
  localparam int unsigned DROP_SUM_W = $clog2(P + 1);

  // A grant whose slice never raises rerun_active (it ended or was aborted
  // before the grant arrived) is given up after a full round trip.
  // The six extra cycles cover the grant register and the slice's step from the grant into its rerun.
  localparam int unsigned GRANT_WINDOW = CENTRAL_ROUND_TRIP + 6;
  localparam int unsigned WINDOW_W = $clog2(GRANT_WINDOW + 1);

  localparam blh_part_result_t RESULT_RESET = '{
      result: RESULT_NONE,
      diag_overflow: 1'b0,
      fail_bitmap: '0
  };

  typedef enum logic [1:0] {
    RERUN_IDLE,
    RERUN_GRANTED,
    RERUN_ACTIVE
  } rerun_state_e;

  // Unit port registers
  blh_record_msg_t fabric_diag_record_q;
  blh_slice_status_t [P-1:0] fabric_diag_status_q;
  blh_run_end_t sched_diag_end_q;
  logic access_diag_log_pop_q;
  blh_irq_t access_diag_irq_clear_q;
  blh_irq_t access_diag_irq_enable_q;

  // Fail log
  logic log_push_ready;
  logic log_pop_valid;
  blh_fail_record_t log_next;
  logic [LOG_COUNT_W-1:0] log_count;
  logic log_push;
  logic log_pop;
  logic head_load;
  logic log_direct;
  logic head_valid_q;
  blh_fail_record_t head_q;
  logic [LOG_COUNT_W-1:0] entries_q;
  logic record_credit_q;
  logic [P-1:0] record_dropped;
  logic [DROP_SUM_W-1:0] drop_count;
  logic [DROP_SUM_W-1:0] drop_sum_q;
  logic [DROP_W-1:0] dropped_q;

  // Reruns
  rerun_state_e rerun_state_q;
  logic [P-1:0] rerun_owner_q;
  logic [WINDOW_W-1:0] rerun_window_q;
  logic [P-1:0] rerun_request;
  logic [P-1:0] rerun_grant;
  logic rerun_issue;
  logic [P-1:0] rerun_grant_q;
  logic owner_active;
  logic owner_done;

  // Run ends
  logic [P-1:0] slice_end;
  logic [P-1:0] sched_end;
  logic [P-1:0] defer_q;
  blh_run_end_t [P-1:0] defer_end_q;
  logic [P-1:0] end_valid;
  blh_run_end_t [P-1:0] end_event;
  logic [P-1:0] report_new;
  logic [P-1:0] report_new_q;
  logic [P-1:0] done_q;
  logic [P-1:0][3:0] result_out_q;
  blh_part_result_t [P-1:0] part_result_q;

  // Fault reports
  logic [P-1:0] report_valid_q;
  logic [P-1:0][3:0] report_code_q;
  logic [P-1:0][INTERVAL_W-1:0] report_interval_q;
  logic [P-1:0] report_grant;
  logic report_offer;
  logic report_taken;
  logic fault_valid_q;
  logic [PART_W-1:0] fault_partition_q;
  logic [3:0] fault_code_q;
  logic [INTERVAL_W-1:0] fault_interval_q;

  // Interrupts
  blh_irq_t irq_set;
  blh_irq_t irq_status_q;
  blh_irq_t irq_status_d;
  logic irq_q;

  // Register every port from another central unit before any logic. The
  // status stage resets to guarded and recovering like the fabric stages.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_diag_record_q <= '0;
      fabric_diag_status_q <= {P{SLICE_STATUS_RESET}};
      sched_diag_end_q <= '0;
      access_diag_log_pop_q <= 1'b0;
      access_diag_irq_clear_q <= '0;
      access_diag_irq_enable_q <= '0;
    end else begin
      fabric_diag_record_q <= fabric_diag_record;
      fabric_diag_status_q <= fabric_diag_status;
      sched_diag_end_q <= sched_diag_end;
      access_diag_log_pop_q <= access_diag_log_pop;
      access_diag_irq_clear_q <= access_diag_irq_clear;
      access_diag_irq_enable_q <= access_diag_irq_enable;
    end
  end

  // Keep records in arrival order. The fabric sends a record only with a
  // credit for a free entry, so every record that arrives is taken.
  assign log_push = fabric_diag_record_q.valid;

  blh_fifo #(
      .DEPTH (LOG_DEPTH),
      .data_t(blh_fail_record_t)
  ) u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(log_push && !log_direct),
      .push_ready(log_push_ready),
      .push_data (fabric_diag_record_q.record),
      .pop_valid (log_pop_valid),
      .pop_ready (head_load),
      .pop_data  (log_next),
      .count     (log_count)
  );

  // Hold the head record in a register of its own, so Access reads it from
  // a flop. A record that finds the queue empty goes straight to the head,
  // so it shows as early as it did from the queue. Every record that leaves
  // returns its credit to the fabric.
  assign log_pop = access_diag_log_pop_q && head_valid_q;
  assign head_load = log_pop_valid && (!head_valid_q || log_pop);
  assign log_direct = log_push && !log_pop_valid && (!head_valid_q || log_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
      entries_q <= '0;
      record_credit_q <= 1'b0;
    end else begin
      head_valid_q <= head_load || log_direct || (head_valid_q && !log_pop);
      if (head_load) begin
        head_q <= log_next;
      end else if (log_direct) begin
        head_q <= fabric_diag_record_q.record;
      end
      entries_q <= entries_q + LOG_COUNT_W'(log_push) - LOG_COUNT_W'(log_pop);
      record_credit_q <= log_pop;
    end
  end

  assign diag_fabric_record_credit = record_credit_q;

  // Count dropped records, summing the slices in a stage of their own
  always_comb begin
    drop_count = '0;
    for (int unsigned p = 0; p < P; p++) begin
      record_dropped[p] = fabric_diag_status_q[p].record_dropped;
      drop_count = drop_count + DROP_SUM_W'(record_dropped[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_sum_q <= '0;
      dropped_q  <= '0;
    end else begin
      drop_sum_q <= drop_count;
      if (drop_sum_q != '0) begin
        if ({1'b0, dropped_q} + (DROP_W + 1)'(drop_sum_q) > (DROP_W + 1)'({DROP_W{1'b1}})) begin
          dropped_q <= '1;
        end else begin
          dropped_q <= dropped_q + DROP_W'(drop_sum_q);
        end
      end
    end
  end

  assign diag_access_log.not_empty = head_valid_q;
  assign diag_access_log.record = head_q;
  assign diag_access_log.entries = 8'(entries_q);
  assign diag_access_log.dropped = dropped_q;

  // Grant one rerun at a time
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      rerun_request[p] = fabric_diag_status_q[p].rerun_req && (rerun_state_q == RERUN_IDLE);
    end
  end

  blh_rr_arb #(
      .N(P)
  ) u_rerun_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rerun_request),
      .advance(1'b1),
      .grant  (rerun_grant)
  );

  assign rerun_issue = (rerun_request != '0);

  always_comb begin
    owner_active = 1'b0;
    owner_done   = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      if (rerun_owner_q[p]) begin
        owner_active = owner_active | fabric_diag_status_q[p].rerun_active;
        owner_done   = owner_done | fabric_diag_status_q[p].done.valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerun_state_q  <= RERUN_IDLE;
      rerun_owner_q  <= '0;
      rerun_window_q <= '0;
      rerun_grant_q  <= '0;
    end else begin
      rerun_grant_q <= rerun_issue ? rerun_grant : '0;
      case (rerun_state_q)
        RERUN_IDLE: begin
          if (rerun_issue) begin
            rerun_state_q  <= RERUN_GRANTED;
            rerun_owner_q  <= rerun_grant;
            rerun_window_q <= WINDOW_W'(GRANT_WINDOW);
          end
        end
        RERUN_GRANTED: begin
          if (owner_active) begin
            rerun_state_q <= RERUN_ACTIVE;
          end else if (owner_done || (rerun_window_q == '0)) begin
            rerun_state_q <= RERUN_IDLE;
          end
          if (rerun_window_q != '0) begin
            rerun_window_q <= rerun_window_q - 1'b1;
          end
        end
        default: begin
          if (!owner_active || owner_done) begin
            rerun_state_q <= RERUN_IDLE;
          end
        end
      endcase
    end
  end

  assign diag_fabric_rerun_grant = rerun_grant_q;

  // Merge slice ends and scheduler ends per partition. A scheduler end that
  // meets a slice end of the same partition waits one cycle.
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      slice_end[p] = fabric_diag_status_q[p].done.valid;
      sched_end[p] = sched_diag_end_q.valid && (sched_diag_end_q.partition == PART_W'(p));
      end_event[p] = '0;
      end_event[p].valid = 1'b1;
      end_event[p].partition = PART_W'(p);
      if (slice_end[p]) begin
        end_event[p].result = fabric_diag_status_q[p].done.result;
        end_event[p].fail_bitmap = fabric_diag_status_q[p].done.fail_bitmap;
        end_event[p].diag_overflow = fabric_diag_status_q[p].done.diag_overflow;
        end_event[p].admitted = 1'b1;
      end else if (defer_q[p]) begin
        end_event[p] = defer_end_q[p];
      end else begin
        end_event[p] = sched_diag_end_q;
      end
      end_valid[p] = slice_end[p] || defer_q[p] || sched_end[p];
      report_new[p] = end_valid[p] && ((end_event[p].admitted &&
          (end_event[p].result != RESULT_PASS)) || (end_event[p].result == RESULT_RECOVERED));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_q <= '0;
      defer_end_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (sched_end[p] && (slice_end[p] || defer_q[p])) begin
          defer_q[p] <= 1'b1;
          defer_end_q[p] <= sched_diag_end_q;
        end else if (defer_q[p] && !slice_end[p]) begin
          defer_q[p] <= 1'b0;
        end
      end
    end
  end

  // Signal run ends and keep the last result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      report_new_q <= '0;
      result_out_q <= '0;
      part_result_q <= {P{RESULT_RESET}};
    end else begin
      done_q <= end_valid;
      report_new_q <= report_new;
      for (int unsigned p = 0; p < P; p++) begin
        if (end_valid[p]) begin
          result_out_q[p] <= end_event[p].result;
          part_result_q[p].result <= end_event[p].result;
          part_result_q[p].diag_overflow <= end_event[p].diag_overflow;
          part_result_q[p].fail_bitmap <= end_event[p].fail_bitmap;
        end
      end
    end
  end

  assign sm_done = done_q;
  assign sm_result = result_out_q;
  assign diag_access_result = part_result_q;

  // Hold one fault report per partition. The slots are on por_n alone,
  // because a report that the safety manager has not taken must survive a
  // warm reset. It is offered again once the reset ends. A slot loads from
  // the cycle of sm_done, so a warm reset that stops sm_done stops the
  // report too, and the slice sends that end again.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      report_valid_q <= '0;
      report_code_q <= '0;
      report_interval_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (report_new_q[p]) begin
          report_valid_q[p] <= 1'b1;
          report_code_q[p] <= result_out_q[p];
          report_interval_q[p] <= lowest_interval(part_result_q[p].fail_bitmap);
        end else if (report_taken && (fault_partition_q == PART_W'(p))) begin
          report_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  function automatic logic [INTERVAL_W-1:0] lowest_interval(input logic [MAX_INTERVALS-1:0] bitmap);
    lowest_interval = '0;
    for (int index = MAX_INTERVALS - 1; index >= 0; index--) begin
      if (bitmap[index]) begin
        lowest_interval = INTERVAL_W'(index);
      end
    end
  endfunction

  assign diag_sched_report_pending = report_valid_q;

  // Offer one waiting report and hold it until taken
  assign report_offer = !fault_valid_q && (report_valid_q != '0);
  assign report_taken = fault_valid_q && sm_fault_ready;

  blh_rr_arb #(
      .N(P)
  ) u_report_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(report_valid_q),
      .advance(report_offer),
      .grant  (report_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      fault_partition_q <= '0;
      fault_code_q <= '0;
      fault_interval_q <= '0;
    end else begin
      if (report_taken) begin
        fault_valid_q <= 1'b0;
      end else if (report_offer) begin
        fault_valid_q <= 1'b1;
      end
      if (report_offer) begin
        for (int unsigned p = 0; p < P; p++) begin
          if (report_grant[p]) begin
            fault_partition_q <= PART_W'(p);
            fault_code_q <= report_code_q[p];
            fault_interval_q <= report_interval_q[p];
          end
        end
      end
    end
  end

  assign sm_fault_valid = fault_valid_q;
  assign sm_fault_partition = fault_partition_q;
  assign sm_fault_code = fault_code_q;
  assign sm_fault_interval = fault_interval_q;

  // Set status bits from events; a set beats a clear in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set.done = (end_valid != '0);
    irq_set.fault = (report_new != '0);
    irq_set.log = log_push;
    irq_set.log_drop = 1'b0;
    irq_set.rerun_overflow = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      irq_set.log_drop = irq_set.log_drop | record_dropped[p];
      irq_set.rerun_overflow = irq_set.rerun_overflow |
          (slice_end[p] && fabric_diag_status_q[p].done.diag_overflow);
    end
  end

  assign irq_status_d = (irq_status_q & ~access_diag_irq_clear_q) | irq_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= ((irq_status_d & access_diag_irq_enable_q) != '0);
    end
  end

  assign diag_access_irq = irq_status_q;
  assign irq = irq_q;

endmodule
