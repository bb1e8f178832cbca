// Slice reset checker

module blh_slice_reset_chk
  import blh_pkg::*;
(
    input logic clk,
    input logic slice_por_n,
    input logic slice_rst_n,
    input logic guard_freeze_q,
    input blh_slice_done_t seq_guard_end,
    input logic seq_guard_end_sent,
    input blh_slice_done_t guard_seq_end,
    input logic end_resend,
    input logic seq_state_change,
    input logic [3:0] seq_state_next,
    input logic seq_run_start
);

  // Recovery state code as numbered in blh_part_seq
  localparam logic [3:0] SEQ_RECOVERY = 4'd14;

  localparam int unsigned AGE_MAX = RUN_END_LATENCY + 1;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1);

  logic por_active;
  logic warm_active;
  logic warm_active_q;
  logic freeze_q;
  logic end_leave;
  logic end_pending;
  logic [AGE_W-1:0] leave_age_q;
  logic pending_q;
  logic stopped_on_way;
  logic owed_q;
  logic recover_taken_q;
  logic recovery_start;
  logic end_resend_q;
  blh_slice_done_t copy_q;
  logic thaw;

  // Sample the resets through nets of their own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous resets.
  assign por_active = !slice_por_n;
  assign warm_active = !slice_rst_n;

  // Follow every run end from the sequencer to sm_done. A reset that asserts
  // within RUN_END_LATENCY cycles of an end leaving clears it before sm_done,
  // and so does one that meets an end still pending in the release wait.
  assign end_leave = seq_guard_end.valid && seq_guard_end_sent;
  assign end_pending = seq_guard_end.valid && !seq_guard_end_sent;
  assign stopped_on_way = warm_active && !warm_active_q &&
      ((leave_age_q <= AGE_W'(RUN_END_LATENCY)) || pending_q);
  assign thaw = !guard_freeze_q && freeze_q;
  assign recovery_start = seq_state_change && (seq_state_next == SEQ_RECOVERY);

  always_ff @(posedge clk or negedge slice_por_n) begin
    if (!slice_por_n) begin
      warm_active_q <= 1'b0;
      freeze_q <= 1'b1;
      leave_age_q <= AGE_W'(AGE_MAX);
      pending_q <= 1'b0;
      owed_q <= 1'b0;
      recover_taken_q <= 1'b0;
      end_resend_q <= 1'b0;
      copy_q <= '0;
    end else begin
      warm_active_q <= warm_active;
      freeze_q <= guard_freeze_q;
      if (end_leave) begin
        leave_age_q <= AGE_W'(1);
      end else if (leave_age_q != AGE_W'(AGE_MAX)) begin
        leave_age_q <= leave_age_q + 1'b1;
      end
      if (!guard_freeze_q) begin
        pending_q <= end_pending;
      end
      if (end_leave || (end_pending && !guard_freeze_q)) begin
        copy_q <= seq_guard_end;
      end
      if (end_resend) begin
        owed_q <= 1'b0;
      end else if (stopped_on_way) begin
        owed_q <= 1'b1;
      end
      end_resend_q <= end_resend;
      if ((recovery_start || seq_run_start) && !end_resend) begin
        recover_taken_q <= 1'b1;
      end else if (end_leave && !end_resend_q) begin
        recover_taken_q <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (por_active);

  // Guard frozen whenever a slice flop is in warm reset
  frozen_in_warm_reset :
  assert property (warm_active |-> guard_freeze_q);

  // Freeze leads the reset at the slice flops
  for (genvar back = 1; back <= SLICE_FREEZE_LEAD; back++) begin : g_lead
    freeze_leads_reset :
    assert property ($rose(warm_active) |-> $past(guard_freeze_q, back));
  end

  // Freeze outlasts the release at the slice flops
  freeze_trails_release :
  assert property ($fell(warm_active) |-> guard_freeze_q [* SLICE_FREEZE_TRAIL]);

  // Send a kept end again only if the reset stopped its first copy before
  // sm_done, and then always, with the contents of that copy
  end_resent_only_if_stopped :
  assert property (end_resend |-> owed_q);

  stopped_end_resent :
  assert property (thaw && owed_q |-> end_resend);

  resent_end_unchanged :
  assert property (end_resend |-> guard_seq_end == copy_q);

  // Never end a run both with its kept end and with a recovery. A recovery
  // or a run that started after the end left, by a recover command, an
  // earlier warm reset or a new start, ends with its own end.
  no_recovery_after_resend :
  assert property (end_resend && !recover_taken_q |-> !recovery_start);

  // Sequences worth seeing
  warm_reset_at_slice :
  cover property ($rose(warm_active));

  end_stopped_on_way :
  cover property (stopped_on_way);

  end_resent :
  cover property (end_resend);

endmodule
