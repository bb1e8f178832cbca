// Abort bound proof on the partition sequencer

module blh_formal_abort_bound
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                              clk,
    input logic                              por_n,
    input logic                              rst_n,
    input blh_glb_cfg_t                      glb_cfg,
    input blh_run_cfg_t                      run_cfg,
    input blh_slice_ctrl_t                   ctrl,
    input logic                              part_reset_done,
    input logic                              part_quiesce_ack,
    input logic                              engine_idle,
    input blh_slice_done_t                   engine_done,
    input logic                              engine_scan_en,
    input logic            [     NUM_TP-1:0] engine_tp_en,
    input logic            [NUM_DOMAINS-1:0] engine_cg_en
);

  // Sequencer share of the 64-cycle bound, counted as the checker counts it
  localparam int unsigned ABORT_BOUND = 64 - 3 - FABRIC_ROUND_TRIP;
  localparam int unsigned COUNT_W = 8;

  `include "blh_formal_seq_states.svh"

  logic core_rst_n;
  logic core_por_n;
  logic guard_freeze;
  logic reach_guard_freeze;
  logic slice_por_n;
  logic slice_rst_n;
  logic guard_freeze_q;
  blh_guard_state_t guard_seq_state;
  blh_part_ctrl_t seq_guard_ctrl;
  blh_guard_flags_t seq_guard_flags;
  blh_slice_done_t seq_guard_end;
  logic seq_guard_end_sent;
  blh_slice_done_t guard_seq_end;
  blh_seq_status_t seq_status;
  blh_part_ctrl_t part_ctrl;
  blh_part_ctrl_t scan_seq_ctrl;
  logic seq_scan_start;
  logic seq_scan_abort;
  logic part_reset_req;
  logic [3:0] seq_state;
  logic abort_window;
  logic abort_target;
  logic abort_pending_q;
  logic [COUNT_W-1:0] abort_count_q;
  logic [3:0] abort_state_q;
  logic freeze_q;
  logic thaw;
  logic thaw_count_q;

  `include "blh_formal_power_on.svh"
  `include "blh_formal_phase_ref.svh"
  `include "blh_formal_abort_rules.svh"

  `include "blh_formal_warm_reset.svh"

  // Carry the freeze through the slice's reach stages as the top level does
  blh_reach_stage reach (
      .clk                     (clk),
      .por_n                   (core_por_n),
      .rst_n                   (core_rst_n),
      .fabric_reach_down       ('0),
      .reach_slice_down        (),
      .fabric_reach_snap_word  ('0),
      .reach_slice_snap_word   (),
      .fabric_reach_glb_cfg    (glb_cfg),
      .reach_slice_glb_cfg     (),
      .fabric_reach_phase_ref  (1'b0),
      .reach_slice_phase_ref   (),
      .reset_reach_guard_freeze(guard_freeze),
      .reach_slice_guard_freeze(reach_guard_freeze),
      .slice_reach_up          ('0),
      .reach_fabric_up         ()
  );

  // Synchronize the resets and register the freeze as the slice does
  blh_reset_sync por_sync (
      .clk        (clk),
      .async_rst_n(por_n),
      .sync_rst_n (slice_por_n)
  );

  blh_reset_sync warm_sync (
      .clk        (clk),
      .async_rst_n(core_rst_n),
      .sync_rst_n (slice_rst_n)
  );

  always_ff @(posedge clk or negedge slice_por_n) begin
    if (!slice_por_n) begin
      guard_freeze_q <= 1'b1;
    end else begin
      guard_freeze_q <= reach_guard_freeze;
    end
  end

  assign scan_seq_ctrl = '{
          scan_en: engine_scan_en,
          tp_en: engine_tp_en,
          cg_en: engine_cg_en,
          clamp: 1'b1,
          reset_req: 1'b0,
          quiesce_req: 1'b1
      };

  // Sequencer and guard wired as in the slice
  blh_part_seq #(
      .REF_LATENCY(FABRIC_ONE_WAY)
  ) part_seq (
      .clk               (clk),
      .rst_n             (slice_rst_n),
      .guard_freeze      (guard_freeze_q),
      .phase_ref         (phase_ref),
      .glb_cfg           (glb_cfg),
      .run_cfg           (run_cfg),
      .ctrl              (ctrl),
      .part_reset_done   (part_reset_done),
      .part_quiesce_ack  (part_quiesce_ack),
      .guard_seq_state   (guard_seq_state),
      .guard_seq_end     (guard_seq_end),
      .seq_scan_start    (seq_scan_start),
      .seq_scan_abort    (seq_scan_abort),
      .scan_seq_idle     (engine_idle),
      .scan_seq_done     (engine_done),
      .scan_seq_ctrl     (scan_seq_ctrl),
      .seq_guard_ctrl    (seq_guard_ctrl),
      .seq_guard_flags   (seq_guard_flags),
      .seq_guard_end     (seq_guard_end),
      .seq_guard_end_sent(seq_guard_end_sent),
      .seq_status        (seq_status)
  );

  blh_part_guard part_guard (
      .clk               (clk),
      .por_n             (slice_por_n),
      .guard_freeze      (guard_freeze_q),
      .seq_guard_ctrl    (seq_guard_ctrl),
      .seq_guard_flags   (seq_guard_flags),
      .seq_guard_end     (seq_guard_end),
      .seq_guard_end_sent(seq_guard_end_sent),
      .part_ctrl         (part_ctrl),
      .guard_seq_state   (guard_seq_state),
      .guard_seq_end     (guard_seq_end)
  );

  assign seq_state = part_seq.state_q;
  assign part_reset_req = part_ctrl.reset_req;

  // Let the engine stop as the abort_slice proof shows, idle once the abort
  // has reached it for ENGINE_STOP cycles
  always_comb begin
    if (!init_q && slice_rst_n && seq_scan_abort && stop_count_q >= COUNT_W'(ENGINE_STOP)) begin
      assume (engine_idle);
    end
  end

  // Abort of a run from the quiesce request until reset_done rises
  assign abort_window = (seq_state == SEQ_QUIESCE_LOW) || (seq_state == SEQ_QUIESCE)
      || (seq_state == SEQ_CLAMP) || (seq_state == SEQ_SCAN_ENTRY) || (seq_state == SEQ_TEST)
      || (seq_state == SEQ_EXIT) || (seq_state == SEQ_RESET_RAISE)
      || (seq_state == SEQ_RESET_HIGH) || (seq_state == SEQ_RECOVERY && part_ctrl.clamp);

  // Met once the port shows clamp and reset, or the withdrawn quiesce_req of
  // a partition that never left mission mode. A reset timeout ends the wait
  // held and faulted instead.
  assign abort_target = (part_ctrl.clamp && part_ctrl.reset_req && !part_ctrl.scan_en
      && part_ctrl.tp_en == '0) || (!part_ctrl.quiesce_req && !part_ctrl.clamp
      && !seq_guard_flags.out_of_service) || guard_seq_state.flags.faulted;

  // Count from the abort. A warm reset ends the count, and the recovery
  // after it is held to the same bound from the cycle the guard thaws.
  assign thaw = freeze_q && !guard_freeze_q && part_ctrl.clamp && !part_ctrl.reset_req;

  always_ff @(posedge clk) begin
    if (init_q) begin
      abort_pending_q <= 1'b0;
      abort_count_q <= '0;
      abort_state_q <= '0;
      thaw_count_q <= 1'b0;
      freeze_q <= 1'b0;
    end else begin
      freeze_q <= guard_freeze_q;
      if (abort_pending_q) begin
        if (abort_target || guard_freeze_q) begin
          abort_pending_q <= 1'b0;
        end else begin
          abort_count_q <= abort_count_q + 1'b1;
        end
      end else if (!guard_freeze_q && !abort_target
          && (thaw || (ctrl.abort_run && abort_window))) begin
        abort_pending_q <= 1'b1;
        abort_count_q <= COUNT_W'(1);
        abort_state_q <= seq_state;
        thaw_count_q <= thaw;
      end
    end
  end

  always_comb begin
    if (!init_q && abort_pending_q) begin
      assert (abort_count_q <= COUNT_W'(ABORT_BOUND));
    end
  end

  // Show aborts before the acknowledge, in test and after a warm reset
  always_comb begin
    if (!init_q) begin
      cover (abort_pending_q && !thaw_count_q && abort_state_q == SEQ_QUIESCE
             && !part_ctrl.quiesce_req);
      cover (abort_pending_q && !thaw_count_q && abort_state_q == SEQ_TEST && abort_target);
      cover (abort_pending_q && thaw_count_q && abort_target);
    end
  end

endmodule
