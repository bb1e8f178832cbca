// Partition sequencer

module blh_part_seq
  import blh_pkg::*;
#(
    // Cycles the phase reference has travelled from the clock generator
    parameter int unsigned REF_LATENCY = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             guard_freeze,
    input  logic             phase_ref,
    input  blh_glb_cfg_t     glb_cfg,
    input  blh_run_cfg_t     run_cfg,
    input  blh_slice_ctrl_t  ctrl,
    input  logic             part_reset_done,
    input  logic             part_quiesce_ack,
    input  blh_guard_state_t guard_seq_state,
    input  blh_slice_done_t  guard_seq_end,
    output logic             seq_scan_start,
    output logic             seq_scan_abort,
    input  logic             scan_seq_idle,
    input  blh_slice_done_t  scan_seq_done,
    input  blh_part_ctrl_t   scan_seq_ctrl,
    output blh_part_ctrl_t   seq_guard_ctrl,
    output blh_guard_flags_t seq_guard_flags,
    output blh_slice_done_t  seq_guard_end,
    output logic             seq_guard_end_sent,
    output blh_seq_status_t  seq_status
);

  typedef enum logic [3:0] {
    SEQ_START         = 4'd0,
    SEQ_IDLE          = 4'd1,
    SEQ_QUIESCE_LOW   = 4'd2,
    SEQ_QUIESCE       = 4'd3,
    SEQ_CLAMP         = 4'd4,
    SEQ_SCAN_ENTRY    = 4'd5,
    SEQ_TEST          = 4'd6,
    SEQ_EXIT          = 4'd7,
    SEQ_RESET_RAISE   = 4'd8,
    SEQ_RESET_HIGH    = 4'd9,
    SEQ_RESET_LOW     = 4'd10,
    SEQ_RELEASE_CLAMP = 4'd11,
    SEQ_RELEASE       = 4'd12,
    SEQ_DONE          = 4'd13,
    SEQ_RECOVERY      = 4'd14,
    SEQ_FAULTED       = 4'd15
  } seq_state_e;

  localparam logic [TIMEOUT_W-1:0] WAIT_COUNT_MAX = '1;
  localparam int unsigned PHASE_W = 2;
  localparam logic [PHASE_W-1:0] PHASE_LAST = '1;
  localparam logic [PHASE_W-1:0] PHASE_AFTER_REF = PHASE_W'(1 + REF_LATENCY);
  localparam logic [SE_DEPTH_W-1:0] SE_DEPTH_LARGEST = SE_DEPTH_W'(SE_DEPTH_MAX);

  seq_state_e state_q;
  seq_state_e state_d;
  logic state_en;
  logic state_change;
  logic wait_restart;

  logic [PHASE_W-1:0] phase_q;
  logic reference_next;

  logic quiesce_ack_sync;
  logic reset_done_sync;

  logic [TIMEOUT_W-1:0] wait_count_q;
  logic [TIMEOUT_W-1:0] wait_limit;
  logic wait_expired;
  logic quiesce_wait;

  logic run_state;
  logic abort_q;
  logic abort_budget_q;
  logic abort_d;
  logic abort_budget_d;
  logic run_abort;
  logic recovering_q;
  logic recovering_d;

  blh_result_e engine_result_q;
  logic [MAX_INTERVALS-1:0] fail_bitmap_q;
  logic diag_overflow_q;
  logic engine_done_take;
  logic run_start;

  logic fault_valid_q;
  blh_result_e fault_result_q;
  logic fault_set;
  blh_result_e fault_set_result;

  logic end_resend;
  blh_result_e end_result;
  blh_result_e end_result_q;
  logic [MAX_INTERVALS-1:0] end_bitmap;
  logic [MAX_INTERVALS-1:0] end_bitmap_q;
  logic end_overflow;
  logic end_overflow_q;
  logic end_from_engine;
  logic end_from_engine_q;
  blh_result_e done_result;
  blh_slice_done_t done_q;
  logic done_d;
  logic done_pending_q;
  logic scan_start_q;

  blh_part_ctrl_t held_ctrl;
  logic [SE_DEPTH_W-1:0] scan_low_q;
  logic [SE_DEPTH_W-1:0] settle_depth;
  logic scan_settled;
  logic unused_inputs;

  // Synchronize the partition acknowledges. Both come up as high after a
  // reset, so no request rises before the real level has been seen.
  blh_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_quiesce_ack_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(part_quiesce_ack),
      .sync_out(quiesce_ack_sync)
  );

  blh_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_reset_done_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(part_reset_done),
      .sync_out(reset_done_sync)
  );

  // Hold still while the guard is frozen. A freeze always runs into the
  // warm reset, and after it the guard holds the outputs that count.
  assign state_en = !guard_freeze;
  assign state_change = state_en && (state_d != state_q);

  // Track the reference phase, moved on by the reference's own latency. The
  // counter runs on between marks, so a missing phase_ref misplaces a clock
  // change but never stalls a wait.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (phase_ref) begin
      phase_q <= PHASE_AFTER_REF;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Enter a state that changes cg_en only when the next cycle is a
  // reference cycle. The guard register then moves cg_en right after a
  // rising edge common to every domain.
  assign reference_next = (phase_q == PHASE_LAST);

  // Pick the timeout of the current wait
  assign quiesce_wait = (state_q == SEQ_QUIESCE_LOW) || (state_q == SEQ_QUIESCE) ||
      (state_q == SEQ_RELEASE);
  assign wait_limit = quiesce_wait ? glb_cfg.quiesce_timeout : glb_cfg.reset_timeout;
  assign wait_expired = (wait_count_q >= wait_limit);

  // Abort seen now or earlier in this run
  assign run_state = (state_q != SEQ_START) && (state_q != SEQ_IDLE) &&
      (state_q != SEQ_FAULTED) && (state_q != SEQ_RECOVERY) && !recovering_q;
  assign run_abort = abort_q || (ctrl.abort_run && run_state);

  // Step the sequence
  always_comb begin
    state_d = state_q;
    run_start = 1'b0;
    engine_done_take = 1'b0;
    fault_set = 1'b0;
    fault_set_result = RESULT_PASS;
    recovering_d = recovering_q;

    case (state_q)
      SEQ_START: begin
        if (guard_seq_state.flags.faulted) begin
          state_d = SEQ_FAULTED;
        end else if (guard_seq_state.flags.out_of_service) begin
          state_d = SEQ_RECOVERY;
          recovering_d = 1'b1;
        end else begin
          state_d = SEQ_IDLE;
        end
      end

      SEQ_IDLE: begin
        recovering_d = 1'b0;
        if (ctrl.start) begin
          run_start = 1'b1;
          state_d   = ctrl.abort_run ? SEQ_DONE : SEQ_QUIESCE_LOW;
        end
      end

      SEQ_QUIESCE_LOW: begin
        if (run_abort) begin
          state_d = SEQ_DONE;
        end else if (!quiesce_ack_sync) begin
          state_d = SEQ_QUIESCE;
        end else if (wait_expired) begin
          state_d = SEQ_DONE;
          fault_set = 1'b1;
          fault_set_result = RESULT_ACK_STUCK;
        end
      end

      // An acknowledge in the cycle of an abort or an expiry wins
      SEQ_QUIESCE: begin
        if (quiesce_ack_sync) begin
          state_d = SEQ_CLAMP;
        end else if (run_abort) begin
          state_d = SEQ_DONE;
        end else if (wait_expired) begin
          state_d = SEQ_DONE;
          fault_set = 1'b1;
          fault_set_result = RESULT_QUIESCE_TIMEOUT;
        end
      end

      // Drop the clocks on the reference phase
      SEQ_CLAMP: begin
        if (reference_next) begin
          state_d = run_abort ? SEQ_EXIT : SEQ_SCAN_ENTRY;
        end
      end

      SEQ_SCAN_ENTRY: begin
        state_d = run_abort ? SEQ_EXIT : SEQ_TEST;
      end

      // The engine is still idle in the cycle of its start pulse, so an
      // abort then waits a cycle for the engine to take the start and stop.
      SEQ_TEST: begin
        if (run_abort) begin
          if (scan_seq_idle && !scan_start_q) begin
            state_d = SEQ_EXIT;
          end
        end else if (scan_seq_done.valid) begin
          engine_done_take = 1'b1;
          state_d = SEQ_EXIT;
        end
      end

      // Raise reset only once the scan cells see scan_en low
      SEQ_EXIT: begin
        if (!reset_done_sync) begin
          if (scan_settled) begin
            state_d = SEQ_RESET_RAISE;
          end
        end else if (wait_expired) begin
          state_d = SEQ_FAULTED;
        end
      end

      // Start the reset wait here, one cycle before reset_req shows at the
      // port, and keep counting through the wait for the clock restore.
      SEQ_RESET_RAISE: begin
        if (!reset_done_sync && wait_expired) begin
          state_d = SEQ_FAULTED;
        end else if (reference_next) begin
          state_d = SEQ_RESET_HIGH;
        end
      end

      SEQ_RESET_HIGH: begin
        if (reset_done_sync) begin
          state_d = SEQ_RESET_LOW;
        end else if (wait_expired) begin
          state_d = SEQ_FAULTED;
        end
      end

      SEQ_RESET_LOW: begin
        if (!reset_done_sync) begin
          state_d = SEQ_RELEASE_CLAMP;
        end else if (wait_expired) begin
          state_d = SEQ_FAULTED;
        end
      end

      SEQ_RELEASE_CLAMP: begin
        state_d = SEQ_RELEASE;
      end

      SEQ_RELEASE: begin
        if (!quiesce_ack_sync) begin
          state_d = SEQ_DONE;
        end else if (wait_expired) begin
          state_d = SEQ_DONE;
          fault_set = 1'b1;
          fault_set_result = RESULT_ACK_STUCK;
        end
      end

      SEQ_DONE: begin
        state_d = SEQ_IDLE;
        recovering_d = 1'b0;
      end

      // Resume from the values the guard holds, on the reference phase
      SEQ_RECOVERY: begin
        if (reference_next) begin
          if (guard_seq_state.ctrl.reset_req) begin
            state_d = SEQ_RESET_HIGH;
          end else if (guard_seq_state.ctrl.clamp) begin
            state_d = SEQ_EXIT;
          end else begin
            state_d = SEQ_RELEASE_CLAMP;
          end
        end
      end

      SEQ_FAULTED: begin
        recovering_d = 1'b0;
        if (ctrl.recover) begin
          state_d = SEQ_RECOVERY;
          recovering_d = 1'b1;
        end
      end

      default: begin
        state_d = SEQ_START;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_START;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovering_q <= 1'b0;
    end else if (state_en) begin
      recovering_q <= recovering_d;
    end
  end

  // Count cycles of the current wait, saturating
  assign wait_restart = state_change && (state_q != SEQ_RESET_RAISE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (wait_restart) begin
      wait_count_q <= '0;
    end else if (state_en && (wait_count_q != WAIT_COUNT_MAX)) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  // Latch an abort of the run in progress
  always_comb begin
    abort_d = abort_q;
    abort_budget_d = abort_budget_q;
    if (state_q == SEQ_IDLE) begin
      abort_d = ctrl.start && ctrl.abort_run;
      abort_budget_d = ctrl.abort_budget;
    end else if (state_q == SEQ_FAULTED) begin
      // Drop an abort that met the reset-done expiry, so that it never ends
      // the later recover as ABORTED.
      abort_d = 1'b0;
      abort_budget_d = 1'b0;
    end else if (run_state && ctrl.abort_run && !abort_q) begin
      abort_d = 1'b1;
      abort_budget_d = ctrl.abort_budget;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      abort_budget_q <= 1'b0;
    end else if (state_en) begin
      abort_q <= abort_d;
      abort_budget_q <= abort_budget_d;
    end
  end

  // Keep the engine's outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_result_q <= RESULT_PASS;
      fail_bitmap_q   <= '0;
      diag_overflow_q <= 1'b0;
    end else if (state_en && (run_start || engine_done_take)) begin
      engine_result_q <= run_start ? RESULT_PASS : scan_seq_done.result;
      fail_bitmap_q   <= run_start ? '0 : scan_seq_done.fail_bitmap;
      diag_overflow_q <= run_start ? 1'b0 : scan_seq_done.diag_overflow;
    end
  end

  // Keep the first timeout of the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q  <= 1'b0;
      fault_result_q <= RESULT_PASS;
    end else if (state_en) begin
      if (state_q == SEQ_IDLE || state_q == SEQ_FAULTED) begin
        fault_valid_q <= 1'b0;
      end else if (fault_set && !fault_valid_q) begin
        fault_valid_q  <= 1'b1;
        fault_result_q <= fault_set_result;
      end
    end
  end

  // Send again a run end that the guard kept through a warm reset
  assign end_resend = state_change && (state_q == SEQ_START) && guard_seq_end.valid;

  // Pick the result of the run end
  always_comb begin
    if (end_resend) begin
      end_result = guard_seq_end.result;
    end else if (state_d == SEQ_FAULTED) begin
      end_result = RESULT_RESET_TIMEOUT;
    end else if (fault_set) begin
      end_result = fault_set_result;
    end else if (fault_valid_q) begin
      end_result = fault_result_q;
    end else if (abort_d) begin
      end_result = abort_budget_d ? RESULT_BUDGET : RESULT_ABORTED;
    end else if (recovering_q) begin
      end_result = RESULT_RECOVERED;
    end else begin
      end_result = engine_result_q;
    end
  end

  assign end_from_engine = !end_resend && (state_d != SEQ_FAULTED) && !fault_set && !fault_valid_q &&
      !abort_d && !recovering_q;
  assign end_bitmap = end_resend ? guard_seq_end.fail_bitmap : fail_bitmap_q;
  assign end_overflow = end_resend ? guard_seq_end.diag_overflow : diag_overflow_q;

  // Report the run end once, in the cycle the port shows its final values
  assign done_d = end_resend || (state_change && (state_d == SEQ_DONE ||
      (state_d == SEQ_FAULTED && state_q != SEQ_START)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending_q    <= 1'b0;
      end_result_q      <= RESULT_PASS;
      end_bitmap_q      <= '0;
      end_overflow_q    <= 1'b0;
      end_from_engine_q <= 1'b0;
    end else begin
      done_pending_q <= done_d;
      if (done_d) begin
        end_result_q      <= end_result;
        end_bitmap_q      <= end_bitmap;
        end_overflow_q    <= end_overflow;
        end_from_engine_q <= end_from_engine;
      end
    end
  end

  // An abort that arrives in the cycle after the end was picked still turns
  // a PASS or FAIL into ABORTED (or BUDGET), because the done report has not
  // left the slice yet. Fault and timeout results are kept.
  always_comb begin
    done_result = end_result_q;
    if (end_from_engine_q && abort_d) begin
      done_result = abort_budget_d ? RESULT_BUDGET : RESULT_ABORTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q.valid <= done_pending_q;
      if (done_pending_q) begin
        done_q.result <= done_result;
        done_q.fail_bitmap <= end_bitmap_q;
        done_q.diag_overflow <= end_overflow_q;
      end
    end
  end

  // Give the guard the run end to keep. The end is handed over a cycle
  // before done_q shows it, so the guard never takes it in the cycle the
  // warm reset asserts. In the release wait the end is not sent yet, and the
  // guard takes the result it would have.
  always_comb begin
    seq_guard_end = '{
        valid: done_pending_q,
        result: done_result,
        fail_bitmap: end_bitmap_q,
        diag_overflow: end_overflow_q
    };
    seq_guard_end_sent = done_pending_q;
    if (!done_pending_q && (state_q == SEQ_RELEASE)) begin
      seq_guard_end = '{
          valid: 1'b1,
          result: end_result,
          fail_bitmap: fail_bitmap_q,
          diag_overflow: diag_overflow_q
      };
    end
  end

  // Let the scan engine start once scan entry is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_start_q <= 1'b0;
    end else begin
      scan_start_q <= state_change && (state_q == SEQ_SCAN_ENTRY) && (state_d == SEQ_TEST);
    end
  end

  assign seq_scan_start = scan_start_q;
  assign seq_scan_abort = (state_q == SEQ_TEST) && run_abort;

  // Drive the next partition-facing values
  assign held_ctrl = guard_seq_state.ctrl;

  // Count the cycles scan_en has been low at the port, up to the largest
  // depth. A warm reset clears the run's depth, so recovery always waits
  // for the largest one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_low_q <= '0;
    end else if (held_ctrl.scan_en) begin
      scan_low_q <= '0;
    end else if (scan_low_q != SE_DEPTH_LARGEST) begin
      scan_low_q <= scan_low_q + 1'b1;
    end
  end

  assign settle_depth = recovering_q ? SE_DEPTH_LARGEST : run_cfg.se_depth;
  assign scan_settled = (settle_depth == '0) ||
      (!held_ctrl.scan_en && (scan_low_q >= settle_depth - 1'b1));

  always_comb begin
    seq_guard_ctrl = PART_CTRL_MISSION;
    case (state_q)
      SEQ_START, SEQ_FAULTED: begin
        seq_guard_ctrl = held_ctrl;
      end
      SEQ_QUIESCE: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
      end
      SEQ_CLAMP: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
        seq_guard_ctrl.clamp = 1'b1;
      end
      SEQ_SCAN_ENTRY, SEQ_EXIT: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
        seq_guard_ctrl.clamp = 1'b1;
        seq_guard_ctrl.cg_en = '0;
      end
      SEQ_TEST: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
        seq_guard_ctrl.clamp = 1'b1;
        seq_guard_ctrl.scan_en = scan_seq_ctrl.scan_en;
        seq_guard_ctrl.tp_en = scan_seq_ctrl.tp_en;
        seq_guard_ctrl.cg_en = scan_seq_ctrl.cg_en;
      end
      SEQ_RESET_RAISE: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
        seq_guard_ctrl.clamp = 1'b1;
        seq_guard_ctrl.reset_req = 1'b1;
        seq_guard_ctrl.cg_en = '0;
      end
      SEQ_RESET_HIGH: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
        seq_guard_ctrl.clamp = 1'b1;
        seq_guard_ctrl.reset_req = 1'b1;
      end
      SEQ_RESET_LOW: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
        seq_guard_ctrl.clamp = 1'b1;
      end
      SEQ_RELEASE_CLAMP: begin
        seq_guard_ctrl.quiesce_req = 1'b1;
      end
      SEQ_RECOVERY: begin
        seq_guard_ctrl.quiesce_req = held_ctrl.quiesce_req;
        seq_guard_ctrl.clamp = held_ctrl.clamp;
        seq_guard_ctrl.reset_req = held_ctrl.reset_req;
        seq_guard_ctrl.cg_en = held_ctrl.cg_en;
      end
      default: begin
        seq_guard_ctrl = PART_CTRL_MISSION;
      end
    endcase
  end

  // Flags for the guard
  always_comb begin
    seq_guard_flags = '{out_of_service: 1'b0, faulted: 1'b0, fault_code: RESULT_PASS};
    case (state_q)
      SEQ_START: begin
        seq_guard_flags = guard_seq_state.flags;
      end
      SEQ_CLAMP, SEQ_SCAN_ENTRY, SEQ_TEST, SEQ_EXIT, SEQ_RESET_RAISE, SEQ_RESET_HIGH,
          SEQ_RESET_LOW, SEQ_RELEASE_CLAMP, SEQ_RECOVERY: begin
        seq_guard_flags.out_of_service = 1'b1;
      end
      SEQ_FAULTED: begin
        seq_guard_flags = '{
            out_of_service: 1'b1,
            faulted: 1'b1,
            fault_code: RESULT_RESET_TIMEOUT
        };
      end
      default: begin
        seq_guard_flags.out_of_service = 1'b0;
      end
    endcase
  end

  // Fields handled elsewhere in the slice
  assign unused_inputs = ^{
    ctrl.hold,
    ctrl.rerun_grant,
    ctrl.record_credit,
    glb_cfg.rerun_limit,
    glb_cfg.log_stall_limit,
    run_cfg,
    scan_seq_ctrl.clamp,
    scan_seq_ctrl.reset_req,
    scan_seq_ctrl.quiesce_req
  };

  // Status for the slice
  assign seq_status.busy = ((state_q != SEQ_START) && (state_q != SEQ_IDLE) &&
      (state_q != SEQ_FAULTED)) || done_pending_q;
  assign seq_status.out_of_service = guard_seq_state.flags.out_of_service;
  assign seq_status.guarded = (state_q == SEQ_START) &&
      (guard_seq_state.flags.out_of_service || guard_seq_end.valid);
  assign seq_status.recovering = recovering_q;
  assign seq_status.faulted = guard_seq_state.flags.faulted;
  assign seq_status.done = done_q;

endmodule
