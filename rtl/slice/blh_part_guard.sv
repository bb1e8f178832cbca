// Partition guard

module blh_part_guard
  import blh_pkg::*;
(
    input  logic             clk,
    input  logic             por_n,
    input  logic             guard_freeze,
    input  blh_part_ctrl_t   seq_guard_ctrl,
    input  blh_guard_flags_t seq_guard_flags,
    output blh_part_ctrl_t   part_ctrl,
    output blh_guard_state_t guard_seq_state
);

  blh_part_ctrl_t ctrl_q;
  blh_part_ctrl_t ctrl_d;
  blh_guard_flags_t flags_q;
  logic ctrl_en;
  logic cg_force;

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

  // Stop every domain clock of a frozen out-of-service partition
  assign cg_force = guard_freeze && flags_q.out_of_service;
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

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      flags_q <= '{out_of_service: 1'b0, faulted: 1'b0, fault_code: RESULT_PASS};
    end else if (!guard_freeze) begin
      flags_q <= seq_guard_flags;
    end
  end

  assign part_ctrl = ctrl_q;
  assign guard_seq_state = '{flags: flags_q, ctrl: ctrl_q};

endmodule
