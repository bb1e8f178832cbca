// Abort and timeout proof on the slice

module blh_formal_abort_slice
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    `include "blh_formal_slice_inputs.svh"
);

  localparam int unsigned REFERENCE_WAIT = 4;
  localparam int unsigned COUNT_W = 8;

  `include "blh_formal_seq_states.svh"

  // Clock controller capture state as numbered in blh_clk_ctrl
  localparam logic [2:0] CLK_CAPTURE = 3'd4;

  logic slice_rst_n;
  logic seq_freeze;
  logic [3:0] seq_state;
  logic [3:0] seq_state_q;
  logic end_kept_q;
  logic seq_scan_abort;
  logic scan_seq_idle;
  logic wait_restart;
  logic busy_state;
  logic [COUNT_W-1:0] stay;
  logic [COUNT_W-1:0] stay_q;
  logic [COUNT_W-1:0] stay_limit;
  logic run_end;
  logic done_due_q;
  logic launch_issued_q;
  logic abort_in_capture_q;
  logic slice_rst_n_q;
  logic seq_freeze_q;
  logic end_leave;
  logic end_pending;
  logic [COUNT_W-1:0] leave_age_q;
  logic pending_q;
  logic owed_q;
  logic end_resend;
  logic recovery_start;
  logic later_run_start;
  logic recover_taken_q;
  logic end_resend_q;

  `include "blh_formal_phase_ref.svh"
  `include "blh_formal_slice_common.svh"
  `include "blh_formal_abort_rules.svh"

  assign slice_rst_n = dut.slice.slice_rst_n;
  assign seq_freeze = dut.slice.guard_freeze_q;
  assign seq_state = dut.slice.part_seq.state_q;
  assign seq_scan_abort = dut.slice.seq_scan_abort;
  assign scan_seq_idle = dut.slice.scan_seq_idle;

  // Stop the engine within ENGINE_STOP cycles of the abort reaching it
  always_comb begin
    if (!init_q && slice_rst_n && seq_scan_abort && stop_count_q >= COUNT_W'(ENGINE_STOP)) begin
      assert (scan_seq_idle);
    end
  end

  // Count the cycles spent in one sequencer state. The reset wait runs on
  // from the raise into the high state, as the sequencer counts it.
  always_ff @(posedge clk) begin
    seq_state_q <= seq_state;
    end_kept_q  <= dut.slice.guard_seq_end.valid;
  end

  assign wait_restart = (seq_state != seq_state_q)
      && !(seq_state_q == SEQ_RESET_RAISE && seq_state == SEQ_RESET_HIGH);

  always_comb begin
    if (init_q || !slice_rst_n) begin
      stay = '0;
    end else if (wait_restart) begin
      stay = COUNT_W'(1);
    end else if (seq_freeze || stay_q == '1) begin
      stay = stay_q;
    end else begin
      stay = stay_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stay_q <= stay;
  end

  // Every wait ends by its timeout. A clock change adds up to one reference
  // period and the scan-enable settle less than that.
  always_comb begin
    case (seq_state)
      SEQ_QUIESCE_LOW, SEQ_QUIESCE, SEQ_RELEASE: begin
        stay_limit = COUNT_W'(quiesce_timeout) + 1'b1;
      end
      SEQ_EXIT, SEQ_RESET_RAISE, SEQ_RESET_HIGH, SEQ_RESET_LOW: begin
        stay_limit = COUNT_W'(reset_timeout) + COUNT_W'(REFERENCE_WAIT) + 1'b1;
      end
      SEQ_CLAMP, SEQ_RECOVERY: begin
        stay_limit = COUNT_W'(REFERENCE_WAIT);
      end
      default: begin
        stay_limit = COUNT_W'(1);
      end
    endcase
  end

  assign busy_state = (seq_state != SEQ_IDLE) && (seq_state != SEQ_TEST)
      && (seq_state != SEQ_FAULTED);

  always_comb begin
    if (!init_q && slice_rst_n && !seq_freeze && busy_state) begin
      assert (stay <= stay_limit);
    end
  end

  // Every run end, a timeout included, reports done in the next cycle so the
  // scheduler releases its slot, and so does an end kept through a warm reset
  assign run_end = (seq_state != seq_state_q) && (seq_state == SEQ_DONE
      || (seq_state == SEQ_FAULTED && seq_state_q != SEQ_START)
      || (seq_state_q == SEQ_START && end_kept_q));

  always_ff @(posedge clk) begin
    if (init_q || !slice_rst_n) begin
      done_due_q <= 1'b0;
    end else begin
      done_due_q <= run_end;
    end
  end

  always_comb begin
    if (!init_q && slice_rst_n) begin
      assert (dut.slice.seq_status.done.valid == done_due_q);
    end
  end

  // Follow each run end from the sequencer to sm_done. A warm reset that
  // asserts within RUN_END_LATENCY cycles of an end leaving, or that meets an
  // end pending in the release wait, clears it before sm_done.
  assign end_leave = dut.slice.seq_guard_end.valid && dut.slice.seq_guard_end_sent;
  assign end_pending = dut.slice.seq_guard_end.valid && !dut.slice.seq_guard_end_sent;
  assign end_resend = dut.slice.part_seq.end_resend;
  assign recovery_start = dut.slice.part_seq.state_change
      && dut.slice.part_seq.state_d == SEQ_RECOVERY;
  assign later_run_start = recovery_start
      || (dut.slice.part_seq.state_change && dut.slice.part_seq.run_start);

  always_ff @(posedge clk) begin
    slice_rst_n_q <= slice_rst_n;
    seq_freeze_q  <= seq_freeze;
    if (init_q) begin
      leave_age_q <= '1;
    end else if (end_leave) begin
      leave_age_q <= COUNT_W'(1);
    end else if (leave_age_q != '1) begin
      leave_age_q <= leave_age_q + 1'b1;
    end
    if (init_q) begin
      pending_q <= 1'b0;
    end else if (!seq_freeze) begin
      pending_q <= end_pending;
    end
    if (init_q || end_resend) begin
      owed_q <= 1'b0;
    end else if (!slice_rst_n && slice_rst_n_q &&
        (leave_age_q <= COUNT_W'(RUN_END_LATENCY) || pending_q)) begin
      owed_q <= 1'b1;
    end
    end_resend_q <= end_resend;
    if (init_q) begin
      recover_taken_q <= 1'b0;
    end else if (later_run_start && !end_resend) begin
      recover_taken_q <= 1'b1;
    end else if (end_leave && !end_resend_q) begin
      recover_taken_q <= 1'b0;
    end
  end

  // Send a kept end again exactly when the reset cleared its first copy, and
  // never end the same run again through a recovery. A run or a recovery
  // that started after the end left, by a start, a recover command or an
  // earlier warm reset, ends with its own end.
  always_comb begin
    if (!init_q && end_resend) begin
      assert (owed_q);
      assert (recover_taken_q || !recovery_start);
    end
    if (!init_q && !seq_freeze && seq_freeze_q && owed_q) begin
      assert (end_resend);
    end
  end

  // Note an abort in a capture window after its launch pulse was issued and
  // before its capture pulse
  always_ff @(posedge clk) begin
    if (init_q || dut.slice.clk_ctrl.state_q != CLK_CAPTURE) begin
      launch_issued_q <= 1'b0;
    end else if (dut.slice.clk_ctrl.capture_pulse != '0) begin
      launch_issued_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q || !part_quiesce_req) begin
      abort_in_capture_q <= 1'b0;
    end else if (dut.slice.down_q.ctrl.abort_run && seq_state == SEQ_TEST && launch_issued_q
        && dut.slice.clk_ctrl.state_q == CLK_CAPTURE && dut.slice.clk_ctrl.remain_q != '0) begin
      abort_in_capture_q <= 1'b1;
    end
  end

  // Show an abort between launch and capture, a quiesce timeout and a reset
  // timeout
  always_comb begin
    if (!init_q) begin
      cover (abort_in_capture_q && part_clamp && part_reset_req);
      cover (slice_up.status.done.valid && slice_up.status.done.result == RESULT_QUIESCE_TIMEOUT);
      cover (slice_up.status.done.valid && slice_up.status.done.result == RESULT_RESET_TIMEOUT);
      cover (end_resend && dut.slice.guard_seq_end.result == RESULT_RESET_TIMEOUT);
    end
  end

endmodule
