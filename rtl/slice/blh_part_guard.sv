// Partition guard

module blh_part_guard
  import blh_pkg::*;
(
    input  logic             clk,
    input  logic             por_n,
    input  logic             guard_freeze,
    input  blh_part_ctrl_t   seq_guard_ctrl,
    input  blh_guard_flags_t seq_guard_flags,
    input  blh_slice_done_t  seq_guard_end,
    input  logic             seq_guard_end_sent,
    output blh_part_ctrl_t   part_ctrl,
    output blh_guard_state_t guard_seq_state,
    output blh_slice_done_t  guard_seq_end
);

  localparam int unsigned END_AGE_W = (RUN_END_WATCH > 2) ? $clog2(RUN_END_WATCH - 1) : 1;
  localparam logic [END_AGE_W-1:0] END_AGE_LAST = END_AGE_W'(RUN_END_WATCH - 2);

  blh_part_ctrl_t ctrl_q;
  blh_part_ctrl_t ctrl_d;
  blh_guard_flags_t flags_q;
  logic ctrl_en;
  logic cg_force;
  logic flags_load;
  blh_slice_done_t end_q;
  logic end_sent_q;
  logic end_cut_q;
  logic [END_AGE_W-1:0] end_age_q;
  logic end_load;

  if (RUN_END_WATCH < 2) begin : g_watch_check
    $error("blh_part_guard needs an end watch of at least two cycles");
  end

  // Let only quiesce_req leave mission values while the sequencer reports
  // the partition in service, so a sequencer fault cannot reach the
  // partition.
  always_comb begin
    ctrl_d = seq_guard_ctrl;
    if (!seq_guard_flags.out_of_service) begin
      ctrl_d = PART_CTRL_MISSION;
      ctrl_d.quiesce_req = seq_guard_ctrl.quiesce_req;
    end
  end

  // Stop every domain clock of a frozen out-of-service partition while its
  // clamp is high. Once the clamp has fallen at release the partition is out
  // of reset with mission state only, and its clocks keep running.
  assign cg_force = guard_freeze && flags_q.out_of_service && ctrl_q.clamp;
  assign ctrl_en  = !guard_freeze || cg_force;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      ctrl_q <= PART_CTRL_MISSION;
    end else if (ctrl_en) begin
      if (guard_freeze) begin
        ctrl_q.cg_en <= '0;
      end else begin
        ctrl_q <= ctrl_d;
      end
    end
  end

  // Take the flags with a run end that leaves the sequencer in the first
  // frozen cycle too. A reset-done expiry there would otherwise be kept as an
  // end and still leave the flags out of service and not faulted, so the
  // partition would recover and end the same run twice.
  assign flags_load = !guard_freeze || (seq_guard_end.valid && seq_guard_end_sent);

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      flags_q <= '{out_of_service: 1'b0, faulted: 1'b0, fault_code: RESULT_PASS};
    end else if (flags_load) begin
      flags_q <= seq_guard_flags;
    end
  end

  // Keep the run end until it is past the warm reset's reach. A pending end
  // from the release wait follows the flags and stops at the freeze. A sent
  // end is taken even while frozen, and a freeze within RUN_END_WATCH cycles
  // marks it cut, so the sequencer sends it again after the thaw.
  assign end_load = seq_guard_end.valid && (seq_guard_end_sent || !guard_freeze);

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      end_q      <= '0;
      end_sent_q <= 1'b0;
      end_cut_q  <= 1'b0;
      end_age_q  <= '0;
    end else if (end_load) begin
      end_q      <= seq_guard_end;
      end_sent_q <= seq_guard_end_sent;
      end_cut_q  <= guard_freeze;
      end_age_q  <= '0;
    end else if (end_q.valid) begin
      if (guard_freeze) begin
        end_cut_q <= 1'b1;
      end else if (end_sent_q && !end_cut_q) begin
        if (end_age_q == END_AGE_LAST) begin
          end_q.valid <= 1'b0;
        end else begin
          end_age_q <= end_age_q + 1'b1;
        end
      end
    end
  end

  assign part_ctrl = ctrl_q;
  assign guard_seq_state = '{flags: flags_q, ctrl: ctrl_q};
  assign guard_seq_end = end_q;

endmodule
