// Pattern sequencer

module blh_pat_seq
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                [    PART_W-1:0] cfg_part_index,
    input  logic                                 cfg_ate,
    input  logic                                 cfg_diag_en,
    input  logic                                 cfg_diag_first_only,
    input  logic                [INTERVAL_W-1:0] cfg_num_intervals_m1,
    input  blh_glb_cfg_t                         glb_cfg,
    input  blh_slice_ctrl_t                      ctrl,
    input  blh_table_rsp_t                       down_table_rsp,
    output blh_prefetch_req_t                    pat_up_prefetch,
    output blh_record_msg_t                      pat_up_record,
    input  logic                                 seq_scan_start,
    input  logic                                 seq_scan_abort,
    output logic                                 scan_seq_idle,
    output blh_slice_done_t                      scan_seq_done,
    output logic                                 pat_status_stopped,
    output logic                                 pat_status_rerun_req,
    output logic                                 pat_status_rerun_active,
    output logic                                 pat_status_record_dropped,
    output logic                                 pat_status_record_discard,
    output logic                                 pat_status_ate_active,
    output logic                                 seq_unit_active,
    output logic                                 seq_decomp_active,
    output blh_clk_run_ctrl_t                    seq_clk_ctrl,
    output blh_pat_cmd_msg_t                     seq_clk_cmd,
    input  logic                                 clk_seq_cmd_ready,
    input  blh_clk_run_status_t                  clk_seq_status,
    input  logic                                 misr_seq_result_valid,
    input  blh_sig_result_t                      misr_seq_result,
    input  logic                                 misr_seq_golden_take,
    output logic                [    MISR_W-1:0] seq_misr_golden
);

  localparam int unsigned GOLDEN_DEPTH = 8;
  localparam int unsigned GOLDEN_COUNT_W = $clog2(GOLDEN_DEPTH + 1);
  // Eight record slots let a rerun of short patterns keep loading while each
  // of its records waits a credit round trip
  localparam int unsigned RECORD_DEPTH = 8;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned RECORD_GRACE = FABRIC_ROUND_TRIP;
  localparam int unsigned RECORD_GRACE_W = $clog2(RECORD_GRACE + 1);
  localparam int unsigned RESULT_W = PATTERN_W + 1;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned SETTLE_W = 3;

  typedef enum logic [3:0] {
    PAT_IDLE = 4'd0,
    PAT_WAIT_SCAN = 4'd1,
    PAT_NORMAL = 4'd2,
    PAT_NORMAL_DRAIN = 4'd3,
    PAT_RERUN_REQ = 4'd4,
    PAT_RERUN = 4'd5,
    PAT_RERUN_DRAIN = 4'd6,
    PAT_STOP = 4'd7,
    PAT_ABORT = 4'd8,
    PAT_DONE = 4'd9
  } pat_state_e;

  pat_state_e state_q;
  pat_state_e state_d;
  logic run_begin;
  logic abort_event;

  logic prefetch_want_q;
  logic [INTERVAL_W-1:0] prefetch_entry_q;
  logic prefetch_outstanding_q;
  logic prefetch_stale_q;
  logic prefetch_send;
  logic prefetch_request;
  logic [INTERVAL_W-1:0] prefetch_request_entry;
  logic table_reply;
  logic prefetch_now;
  logic entry_take;
  logic entry_valid;
  blh_table_entry_t entry;
  blh_table_entry_t entry_q;
  logic entry_valid_q;

  logic issuing;
  logic issue_fire;
  logic issue_first_q;
  logic issue_flush_q;
  logic pass_start_q;
  logic [INTERVAL_W-1:0] issue_interval_q;
  logic [PATTERN_W-1:0] issue_pattern_q;
  logic [PATTERN_W-1:0] issue_patterns_m1_q;
  logic [NUM_TP-1:0] issue_tp_en_q;
  logic issue_last_pattern;
  logic issue_last_interval;
  logic issue_ready;
  logic rerun_pass;

  logic golden_push;
  logic golden_push_ready;
  logic golden_pop_valid;
  logic golden_pop;
  logic [GOLDEN_COUNT_W-1:0] golden_count;

  logic [RESULT_W-1:0] results_q;
  logic [RESULT_W-1:0] results_expected;
  logic [MAX_INTERVALS-1:0] fail_bitmap_q;
  logic [MAX_INTERVALS-1:0] rerun_list_q;
  logic [MAX_INTERVALS-1:0] rerun_lowest;
  logic [INTERVAL_W-1:0] rerun_interval_q;
  logic [INTERVAL_W-1:0] rerun_next_index;
  logic [RERUN_LIMIT_W-1:0] rerun_timer_q;
  logic rerun_overflow;
  logic diag_overflow_q;
  logic [SETTLE_W-1:0] settle_q;
  logic drained;

  blh_fail_record_t record_push_data;
  blh_fail_record_t record_head;
  logic record_push_ready;
  logic record_head_valid;
  logic record_pop;
  logic [RECORD_COUNT_W-1:0] record_count;
  logic [RECORD_COUNT_W-1:0] record_reserved_q;
  logic record_discard;
  logic abort_now;
  logic record_credit_q;
  logic record_credit;
  logic record_inflight_q;
  logic [RECORD_GRACE_W-1:0] record_wait_q;
  logic record_late;
  logic record_send;
  logic record_load;
  logic record_drop;
  logic record_waiting;
  logic record_held_q;
  logic record_expired_q;
  logic [TIMEOUT_W-1:0] record_stall_d;
  logic [TIMEOUT_W-1:0] record_stall_q;
  logic unused_inputs;

  assign run_begin   = ctrl.start;
  assign abort_event = seq_scan_abort || ctrl.abort_run;
  assign rerun_pass  = (state_q == PAT_RERUN) || (state_q == PAT_RERUN_DRAIN);

  // Run state
  always_comb begin
    state_d = state_q;
    case (state_q)
      PAT_IDLE: begin
        if (run_begin) begin
          state_d = PAT_WAIT_SCAN;
        end
      end
      PAT_WAIT_SCAN: begin
        if (abort_event) begin
          state_d = PAT_IDLE;
        end else if (seq_scan_start) begin
          state_d = PAT_NORMAL;
        end
      end
      PAT_NORMAL: begin
        if (issue_fire && issue_flush_q) begin
          state_d = PAT_NORMAL_DRAIN;
        end
      end
      PAT_NORMAL_DRAIN: begin
        if (drained) begin
          if (!cfg_ate && cfg_diag_en && (fail_bitmap_q != '0)) begin
            state_d = PAT_RERUN_REQ;
          end else begin
            state_d = PAT_DONE;
          end
        end
      end
      PAT_RERUN_REQ: begin
        if (ctrl.rerun_grant) begin
          state_d = PAT_RERUN;
        end
      end
      PAT_RERUN: begin
        if (rerun_overflow) begin
          state_d = PAT_STOP;
        end else if (issue_fire && issue_flush_q) begin
          state_d = PAT_RERUN_DRAIN;
        end
      end
      PAT_RERUN_DRAIN: begin
        if (rerun_overflow) begin
          state_d = PAT_STOP;
        end else if (drained) begin
          if (cfg_diag_first_only || ((rerun_list_q & ~rerun_lowest) == '0)) begin
            state_d = PAT_DONE;
          end else begin
            state_d = PAT_RERUN_REQ;
          end
        end
      end
      PAT_STOP: begin
        if (clk_seq_status.idle) begin
          state_d = PAT_DONE;
        end
      end
      PAT_ABORT: begin
        if (clk_seq_status.idle) begin
          state_d = PAT_IDLE;
        end
      end
      PAT_DONE: state_d = PAT_IDLE;
      default:  state_d = PAT_IDLE;
    endcase
    if (abort_event && (state_q != PAT_IDLE) && (state_q != PAT_WAIT_SCAN)) begin
      state_d = PAT_ABORT;
    end
    if (run_begin && (state_q == PAT_WAIT_SCAN)) begin
      state_d = PAT_WAIT_SCAN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PAT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Table prefetch, one request outstanding
  always_comb begin
    prefetch_request = 1'b0;
    prefetch_request_entry = '0;
    if (run_begin) begin
      prefetch_request = 1'b1;
    end else if (issue_fire && issue_first_q && !issue_flush_q && !rerun_pass
                 && (issue_interval_q != cfg_num_intervals_m1)) begin
      prefetch_request = 1'b1;
      prefetch_request_entry = issue_interval_q + 1'b1;
    end else if (state_q != PAT_RERUN_REQ && state_d == PAT_RERUN_REQ) begin
      prefetch_request = 1'b1;
      prefetch_request_entry = rerun_next_index;
    end
  end

  // Send a new request in its own cycle, and in the cycle the last reply
  // arrives. The boundary flops add two cycles to the round trip, and this
  // and the reply bypass below win them back.
  assign prefetch_now = prefetch_request && !abort_event;
  assign prefetch_send = (prefetch_want_q || prefetch_now)
      && (!prefetch_outstanding_q || table_reply);
  assign table_reply = down_table_rsp.valid && (down_table_rsp.partition == cfg_part_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_want_q <= 1'b0;
      prefetch_entry_q <= '0;
      prefetch_outstanding_q <= 1'b0;
      prefetch_stale_q <= 1'b0;
    end else begin
      if (prefetch_request) begin
        prefetch_want_q  <= !(prefetch_now && prefetch_send);
        prefetch_entry_q <= prefetch_request_entry;
      end else if (prefetch_send) begin
        prefetch_want_q <= 1'b0;
      end
      if (prefetch_send) begin
        prefetch_outstanding_q <= 1'b1;
      end else if (table_reply) begin
        prefetch_outstanding_q <= 1'b0;
      end
      if (run_begin || (state_d == PAT_ABORT && state_q != PAT_ABORT)) begin
        prefetch_stale_q <= prefetch_outstanding_q && !table_reply;
      end else if (table_reply) begin
        prefetch_stale_q <= 1'b0;
      end
      if (state_d == PAT_ABORT && state_q != PAT_ABORT) begin
        prefetch_want_q <= 1'b0;
      end
    end
  end

  assign pat_up_prefetch = '{
          valid: prefetch_send,
          entry: prefetch_now ? prefetch_request_entry : prefetch_entry_q
      };

  // Table entry, usable in the cycle its reply arrives
  assign entry_take = table_reply && !prefetch_stale_q
      && (down_table_rsp.entry == prefetch_entry_q);
  assign entry_valid = entry_valid_q || entry_take;
  assign entry = entry_valid_q ? entry_q : down_table_rsp.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      entry_valid_q <= 1'b0;
    end else if (run_begin || state_q == PAT_ABORT) begin
      entry_valid_q <= 1'b0;
    end else if (issue_fire && issue_first_q && !issue_flush_q) begin
      entry_valid_q <= 1'b0;
    end else if (entry_take) begin
      entry_q <= down_table_rsp.data;
      entry_valid_q <= 1'b1;
    end
  end

  // Lowest failing interval left to rerun
  function automatic logic [INTERVAL_W-1:0] lowest_index(input logic [MAX_INTERVALS-1:0] bits);
    logic [INTERVAL_W-1:0] index;
    index = '0;
    for (int signed position = MAX_INTERVALS - 1; position >= 0; position--) begin
      if (bits[position]) begin
        index = INTERVAL_W'(position);
      end
    end
    return index;
  endfunction

  assign rerun_lowest = rerun_list_q & (~rerun_list_q + 1'b1);
  assign rerun_next_index = (state_q == PAT_RERUN_DRAIN) ? lowest_index(
      rerun_list_q & ~rerun_lowest
  ) : lowest_index(
      fail_bitmap_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerun_list_q <= '0;
      rerun_interval_q <= '0;
    end else if (state_q == PAT_NORMAL_DRAIN && state_d == PAT_RERUN_REQ) begin
      rerun_list_q <= fail_bitmap_q;
      rerun_interval_q <= rerun_next_index;
    end else if (state_q == PAT_RERUN_DRAIN && state_d == PAT_RERUN_REQ) begin
      rerun_list_q <= rerun_list_q & ~rerun_lowest;
      rerun_interval_q <= rerun_next_index;
    end
  end

  // Command issue
  assign issuing = (state_q == PAT_NORMAL) || (state_q == PAT_RERUN);
  assign issue_last_pattern = issue_first_q ? (entry.ctrl.patterns_m1 == '0)
      : (issue_pattern_q == issue_patterns_m1_q);
  assign issue_last_interval = rerun_pass || (issue_interval_q == cfg_num_intervals_m1);

  always_comb begin
    issue_ready = clk_seq_cmd_ready && issuing && !rerun_overflow;
    if (issue_first_q && !issue_flush_q) begin
      issue_ready = issue_ready && entry_valid && (cfg_ate || rerun_pass || golden_push_ready);
    end
  end

  assign issue_fire = issue_ready;
  assign seq_clk_cmd = '{
          valid: issue_fire,
          cmd: '{
              flush: issue_flush_q,
              reseed: issue_first_q,
              seed: entry.seed,
              threshold: entry.ctrl.hold_threshold,
              weight_en: entry.ctrl.weight_en,
              tp_en: issue_first_q ? entry.ctrl.tp_en : issue_tp_en_q,
              interval: issue_interval_q,
              pattern: issue_pattern_q,
              sig_end: rerun_pass || issue_last_pattern,
              rerun: rerun_pass,
              pass_start: pass_start_q
          }
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_first_q <= 1'b1;
      issue_flush_q <= 1'b0;
      pass_start_q <= 1'b1;
      issue_interval_q <= '0;
      issue_pattern_q <= '0;
      issue_patterns_m1_q <= '0;
      issue_tp_en_q <= '0;
    end else if ((state_q == PAT_WAIT_SCAN) || (state_d == PAT_RERUN && state_q != PAT_RERUN)) begin
      issue_first_q <= 1'b1;
      issue_flush_q <= 1'b0;
      pass_start_q <= 1'b1;
      issue_interval_q <= (state_q == PAT_WAIT_SCAN) ? '0 : rerun_interval_q;
      issue_pattern_q <= '0;
    end else if (issue_fire) begin
      pass_start_q <= 1'b0;
      if (issue_first_q && !issue_flush_q) begin
        issue_patterns_m1_q <= entry.ctrl.patterns_m1;
        issue_tp_en_q <= entry.ctrl.tp_en;
      end
      if (!issue_flush_q) begin
        if (issue_last_pattern) begin
          issue_pattern_q <= '0;
          if (issue_last_interval) begin
            issue_flush_q <= 1'b1;
            issue_first_q <= 1'b0;
          end else begin
            issue_interval_q <= issue_interval_q + 1'b1;
            issue_first_q <= 1'b1;
          end
        end else begin
          issue_pattern_q <= issue_pattern_q + 1'b1;
          issue_first_q   <= 1'b0;
        end
      end
    end
  end

  // Golden signatures in interval order
  assign golden_push = issue_fire && issue_first_q && !issue_flush_q && !cfg_ate && !rerun_pass;
  assign golden_pop = golden_pop_valid && (misr_seq_golden_take || (state_q == PAT_IDLE)
      || (state_q == PAT_ABORT));

  blh_fifo #(
      .DEPTH (GOLDEN_DEPTH),
      .data_t(logic [MISR_W-1:0])
  ) golden_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(golden_push),
      .push_ready(golden_push_ready),
      .push_data (entry.golden),
      .pop_valid (golden_pop_valid),
      .pop_ready (golden_pop),
      .pop_data  (seq_misr_golden),
      .count     (golden_count)
  );

  // Interval results and the failing-interval bitmap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_q <= '0;
      fail_bitmap_q <= '0;
    end else if (state_q == PAT_WAIT_SCAN) begin
      results_q <= '0;
      fail_bitmap_q <= '0;
    end else if (state_d == PAT_RERUN && state_q != PAT_RERUN) begin
      results_q <= '0;
    end else if (misr_seq_result_valid) begin
      results_q <= results_q + 1'b1;
      if (!misr_seq_result.rerun && misr_seq_result.mismatch) begin
        fail_bitmap_q[misr_seq_result.interval] <= 1'b1;
      end
    end
  end

  assign results_expected = rerun_pass ? RESULT_W'(issue_patterns_m1_q) + 1'b1
      : (cfg_ate ? '0 : RESULT_W'(cfg_num_intervals_m1) + 1'b1);

  // Let the last samples leave the compactor before the pass counts as drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!clk_seq_status.drained) begin
      settle_q <= '0;
    end else if (settle_q != SETTLE_W'(SETTLE_CYCLES)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign drained = (settle_q == SETTLE_W'(SETTLE_CYCLES)) && (results_q == results_expected)
      && !record_head_valid && (record_reserved_q == '0) && !misr_seq_result_valid
      && record_credit_q;

  // Rerun time limit from the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerun_timer_q <= '0;
    end else if (ctrl.rerun_grant && state_q == PAT_RERUN_REQ) begin
      rerun_timer_q <= '0;
    end else if (rerun_pass && !rerun_overflow) begin
      rerun_timer_q <= rerun_timer_q + 1'b1;
    end
  end

  assign rerun_overflow = rerun_pass && (rerun_timer_q >= glb_cfg.rerun_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_overflow_q <= 1'b0;
    end else if (state_q == PAT_WAIT_SCAN) begin
      diag_overflow_q <= 1'b0;
    end else if (rerun_overflow) begin
      diag_overflow_q <= 1'b1;
    end
  end

  // Fail records. Every load that ends a signature reserves a queue slot for
  // its result, so compares run back to back and no result is ever lost.
  assign abort_now = abort_event && seq_clk_ctrl.run;
  assign record_discard = !seq_clk_ctrl.run || seq_clk_ctrl.stop;
  assign record_load = misr_seq_result_valid && (misr_seq_result.rerun
      || misr_seq_result.mismatch) && !record_discard;

  always_comb begin
    record_push_data = '0;
    record_push_data.kind = misr_seq_result.rerun ? RECORD_PATTERN : RECORD_INTERVAL;
    record_push_data.partition = cfg_part_index;
    record_push_data.interval = misr_seq_result.interval;
    record_push_data.pattern = misr_seq_result.rerun ? misr_seq_result.pattern : '0;
    record_push_data.expected = misr_seq_result.rerun ? '0 : misr_seq_result.expected;
    record_push_data.actual = misr_seq_result.signature;
  end

  blh_fifo #(
      .DEPTH (RECORD_DEPTH),
      .data_t(blh_fail_record_t)
  ) record_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_load),
      .push_ready(record_push_ready),
      .push_data (record_push_data),
      .pop_valid (record_head_valid),
      .pop_ready (record_pop),
      .pop_data  (record_head),
      .count     (record_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_reserved_q <= '0;
    end else if (record_discard) begin
      record_reserved_q <= '0;
    end else if (clk_seq_status.sig_reserve != misr_seq_result_valid) begin
      record_reserved_q <= clk_seq_status.sig_reserve ? record_reserved_q + 1'b1
          : record_reserved_q - 1'b1;
    end
  end

  assign seq_clk_ctrl.record_room = ((RECORD_COUNT_W + 1)'(record_count)
      + (RECORD_COUNT_W + 1)'(record_reserved_q)) < (RECORD_COUNT_W + 1)'(RECORD_DEPTH);

  // Send the head with the credit. A sent record waits in the fabric until
  // the log takes it, and the credit comes back only then or when the fabric
  // removes it. In the normal pass a record still in flight after the grace
  // time stalls the next pattern boundary up to the stall limit, then it is
  // dropped, which the fabric counts only if it still held the record.
  // Records left when a run stops or aborts are discarded, here and in the
  // fabric.
  assign record_credit = record_credit_q || ctrl.record_credit;
  assign record_send = record_head_valid && record_credit && !record_discard;
  assign record_late = record_inflight_q && (record_wait_q == RECORD_GRACE_W'(RECORD_GRACE));

  // Count only cycles that wait for the record: a held load, or the pass end
  // once its last load is done. The flush is issued while earlier loads still
  // shift, so a drain state alone would count cycles in which nothing waits.
  // A load held at an edge common to every domain keeps counting in the
  // cycles up to the next such edge, so the limit is in cycles at any ratio.
  assign record_waiting = record_late && !rerun_pass && (clk_seq_status.load_ready
      || (record_held_q && !ctrl.hold)
      || ((state_q == PAT_NORMAL_DRAIN) && clk_seq_status.drained));
  assign record_drop = record_waiting && record_expired_q && !record_discard;
  assign record_pop = record_send || (record_head_valid && record_discard);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_inflight_q <= 1'b0;
    end else if (record_send) begin
      record_inflight_q <= 1'b1;
    end else if (ctrl.record_credit || record_drop || record_discard) begin
      record_inflight_q <= 1'b0;
    end
  end

  // Let a record in flight pass a pattern boundary for one fabric round trip
  // only. A later boundary waits for the credit or the drop, so the stall
  // limit runs from the boundary right after the record was sent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_wait_q <= '0;
    end else if (!record_inflight_q) begin
      record_wait_q <= '0;
    end else if (!record_late) begin
      record_wait_q <= record_wait_q + 1'b1;
    end
  end

  // Keep a load held for the record until it starts, the record leaves or
  // another hold comes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_held_q <= 1'b0;
    end else if (!record_late || record_drop || ctrl.hold) begin
      record_held_q <= 1'b0;
    end else if (clk_seq_status.load_ready) begin
      record_held_q <= 1'b1;
    end
  end

  // Count the held cycles. The limit is compared a cycle ahead, so the
  // boundary is let go in the cycle of the drop without a path from the
  // count to the load start.
  always_comb begin
    record_stall_d = record_stall_q;
    if (!record_inflight_q || record_drop) begin
      record_stall_d = '0;
    end else if (record_waiting && !record_expired_q && record_stall_q != '1) begin
      record_stall_d = record_stall_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_stall_q   <= '0;
      record_expired_q <= 1'b0;
    end else begin
      record_stall_q   <= record_stall_d;
      record_expired_q <= (record_stall_d >= glb_cfg.log_stall_limit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_credit_q <= 1'b1;
    end else if (record_send) begin
      record_credit_q <= 1'b0;
    end else if (ctrl.record_credit) begin
      record_credit_q <= 1'b1;
    end
  end

  // A rerun keeps loading while its records wait for credits, held back only
  // by the queue slots that every load reserves, so the longer credit round
  // trip does not slow it
  assign pat_up_record = '{valid: record_send, record: record_head};
  assign seq_clk_ctrl.record_block = !rerun_pass && ((record_late && !record_expired_q)
      || (record_head_valid && !record_credit));

  // Engine controls and status
  assign seq_clk_ctrl.run = (state_q == PAT_NORMAL) || (state_q == PAT_NORMAL_DRAIN)
      || (state_q == PAT_RERUN_REQ) || (state_q == PAT_RERUN) || (state_q == PAT_RERUN_DRAIN);
  // Keep the stop through the done state too. A stopped rerun then holds the
  // port values until the partition sequencer takes the end, so scan_en falls
  // at its exit and not a cycle before it.
  assign seq_clk_ctrl.stop = (state_q == PAT_STOP) || (state_q == PAT_ABORT)
      || (state_q == PAT_DONE) || rerun_overflow || abort_now;
  assign seq_clk_ctrl.hold = ctrl.hold;
  assign seq_unit_active = seq_clk_ctrl.run;
  assign seq_decomp_active = seq_clk_ctrl.run && cfg_ate;
  assign scan_seq_idle = clk_seq_status.idle;

  assign scan_seq_done = '{
          valid: (state_q == PAT_DONE),
          result: (!cfg_ate && fail_bitmap_q != '0) ? RESULT_FAIL : RESULT_PASS,
          fail_bitmap: fail_bitmap_q,
          diag_overflow: diag_overflow_q
      };

  assign pat_status_stopped = clk_seq_status.stopped;
  assign pat_status_rerun_req = (state_q == PAT_RERUN_REQ);
  assign pat_status_rerun_active = rerun_pass;
  assign pat_status_record_dropped = record_drop;
  assign pat_status_record_discard = record_discard;
  assign pat_status_ate_active = seq_decomp_active;

  assign unused_inputs = ^{ctrl.abort_budget, ctrl.recover, golden_count, glb_cfg.quiesce_timeout,
                           glb_cfg.reset_timeout, record_push_ready};

endmodule
