// Partition sequencer checker

module blh_part_seq_chk
  import blh_pkg::*;
#(
    // Cycles the sequencer may take from the abort at its own input, after the
    // scheduler and a round trip's worth of fabric and boundary stages
    parameter int unsigned ABORT_BOUND = 64 - 3 - FABRIC_ROUND_TRIP,
    // Cycles the phase reference has travelled from the clock generator
    parameter int unsigned REF_LATENCY = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             guard_freeze,
    input logic                             phase_ref,
    input blh_guard_state_t                 guard_seq_state,
    input logic                             part_quiesce_ack,
    input logic                             part_reset_done,
    input logic                             abort_run,
    input logic                             abort_window,
    input logic                             exit_blocked,
    input logic                             cg_from_sequencer,
    input blh_run_cfg_t                     run_cfg,
    input logic                             recovering,
    input logic                             scan_entry,
    input logic                             in_test,
    input logic             [TIMEOUT_W-1:0] quiesce_timeout,
    input logic             [TIMEOUT_W-1:0] reset_timeout,
    input logic                             start_taken,
    input logic             [          3:0] state_code,
    input logic                             at_start,
    input logic                             at_done,
    input logic                             at_faulted,
    input logic                             quiesce_phase,
    input logic                             quiesce_wait,
    input logic                             reset_wait,
    input logic                             reset_raise,
    input logic                             reset_high,
    input logic                             reference_wait,
    input logic                             open_wait,
    input logic                             done_valid,
    input logic                             end_owed
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned REFERENCE_WAIT = 4;

  typedef enum logic [2:0] {
    HANDSHAKE_UNKNOWN   = 3'd0,
    HANDSHAKE_NONE      = 3'd1,
    HANDSHAKE_REQUESTED = 3'd2,
    HANDSHAKE_DONE_HIGH = 3'd3,
    HANDSHAKE_REQ_LOW   = 3'd4,
    HANDSHAKE_COMPLETE  = 3'd5
  } handshake_e;
  localparam logic [1:0] PHASE_AT_REF = 2'(REF_LATENCY);

  blh_part_ctrl_t port;
  blh_guard_flags_t flags;
  blh_result_e unused_fault_code;
  logic unused_run_cfg;
  logic reset_active;
  logic abort_target;
  logic [NUM_DOMAINS-1:0] cg_last_q;
  logic cg_checked_q;
  logic out_of_service_last_q;
  logic reference_last_q;
  logic cg_moved;
  logic abort_counting_q;
  logic [COUNT_W-1:0] abort_count_q;
  logic [SE_DEPTH_MAX+1:1] scan_history_q;
  logic [SE_DEPTH_MAX+1:1] settle_window;
  logic [SE_DEPTH_W-1:0] settle_depth;
  logic cell_scan_en;
  logic [1:0] phase_q;
  logic [1:0] phase_now;
  logic [NUM_DOMAINS-1:0] edge_now;
  logic entry_pending_q;
  logic pulse_now;
  logic run_open_q;
  handshake_e handshake_q;
  handshake_e handshake_d;
  logic reset_req_q;
  logic reset_done_q;
  logic clamp_q;
  logic freeze_q;
  logic clamp_release;
  logic withdraw_counting_q;
  logic [COUNT_W-1:0] withdraw_count_q;
  logic withdraw_target;
  logic [3:0] state_code_q;
  logic at_start_q;
  logic end_owed_q;
  logic stay_restart;
  logic [COUNT_W-1:0] stay_q;
  logic [TIMEOUT_W-1:0] stay_timeout;
  logic [TIMEOUT_W-1:0] timeout_max_q;
  logic [TIMEOUT_W-1:0] timeout_max;
  logic [TIMEOUT_W:0] stay_limit;
  logic reset_raise_q;
  logic run_end;
  logic run_end_q;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign reset_active = !rst_n;
  assign port = guard_seq_state.ctrl;
  assign flags = guard_seq_state.flags;
  assign unused_fault_code = flags.fault_code;
  assign unused_run_cfg = ^run_cfg;

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // Four-phase rules at the partition
  quiesce_rises_on_ack_low :
  assert property ($rose(port.quiesce_req) |-> !part_quiesce_ack);

  reset_rises_on_done_low :
  assert property ($rose(port.reset_req) |-> !part_reset_done);

  reset_rises_with_clocks_off :
  assert property ($rose(port.reset_req) |-> port.cg_en == '0 && $past(port.cg_en) == '0);

  reset_falls_after_done :
  assert property ($fell(port.reset_req) |-> part_reset_done);

  reset_only_with_clamp :
  assert property (port.reset_req |-> port.clamp && port.quiesce_req);

  reset_without_scan :
  assert property (port.reset_req |-> !port.scan_en && port.tp_en == '0);

  clamp_only_quiesced :
  assert property (port.clamp |-> port.quiesce_req && flags.out_of_service);

  // Mission values in service
  mission_in_service :
  assert property (!flags.out_of_service |->
      !port.scan_en && port.tp_en == '0 && port.cg_en == '1 && !port.clamp && !port.reset_req);

  faulted_out_of_service :
  assert property (flags.faulted |-> flags.out_of_service);

  // Faulted holds its outputs
  faulted_holds :
  assert property (flags.faulted && $past(
      flags.faulted
  ) |-> $stable(
      port.clamp
  ) && $stable(
      port.quiesce_req
  ) && $stable(
      port.reset_req
  ));

  // Keep the previous cycle for the clock change check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_last_q <= '0;
      cg_checked_q <= 1'b0;
      out_of_service_last_q <= 1'b0;
      reference_last_q <= 1'b0;
    end else begin
      cg_last_q <= port.cg_en;
      cg_checked_q <= !guard_freeze && cg_from_sequencer;
      out_of_service_last_q <= flags.out_of_service;
      reference_last_q <= (phase_now == 2'd0);
    end
  end

  // Sequencer clock changes land after a reference cycle. The freeze force
  // and the engine's own pulses are left out.
  assign cg_moved = cg_checked_q && (port.cg_en != cg_last_q) &&
      (flags.out_of_service || out_of_service_last_q);

  cg_change_after_reference :
  assert property (cg_moved |-> reference_last_q);

  // Count from an abort to clamp and reset at the port
  assign abort_target = port.clamp && port.reset_req && !port.scan_en && port.tp_en == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_counting_q <= 1'b0;
      abort_count_q <= '0;
    end else if (abort_counting_q) begin
      if (abort_target || exit_blocked || flags.faulted) begin
        abort_counting_q <= 1'b0;
      end else if (abort_count_q != '1) begin
        abort_count_q <= abort_count_q + 1'b1;
      end
    end else if (abort_run && abort_window && !abort_target) begin
      abort_counting_q <= 1'b1;
      abort_count_q <= COUNT_W'(1);
    end
  end

  abort_reaches_reset :
  assert property (abort_counting_q |-> int'(abort_count_q) <= int'(ABORT_BOUND));

  // Port scan_en of the last cycles, taken as high across a reset so that a
  // request raised too early after one is still caught
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_history_q <= '1;
    end else begin
      scan_history_q <= {scan_history_q[SE_DEPTH_MAX:1], port.scan_en};
    end
  end

  // Scan enable as the scan cells see it through the run's pipeline
  assign cell_scan_en = (run_cfg.se_depth == '0) ? port.scan_en : scan_history_q[run_cfg.se_depth];

  // Recovery has lost the depth and settles for the largest
  assign settle_depth = recovering ? SE_DEPTH_W'(SE_DEPTH_MAX) : run_cfg.se_depth;

  always_comb begin
    for (int unsigned back = 1; back <= SE_DEPTH_MAX + 1; back++) begin
      settle_window[back] = (back <= int'(settle_depth) + 1);
    end
  end

  reset_after_cells_settle :
  assert property ($rose(port.reset_req) |-> (scan_history_q & settle_window) == '0);

  release_with_cells_low :
  assert property ($fell(
      flags.out_of_service
  ) && !$past(
      guard_freeze
  ) |-> !port.scan_en && scan_history_q == '0);

  // Domain edges of this cycle, for the first shift pulse of a run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_now + 2'd1;
    end
  end

  assign phase_now = phase_ref ? PHASE_AT_REF : phase_q;

  always_comb begin
    for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
      case (run_cfg.ratio[domain])
        RATIO_1: edge_now[domain] = 1'b1;
        RATIO_2: edge_now[domain] = !phase_now[0];
        default: edge_now[domain] = (phase_now == 2'd0);
      endcase
    end
  end

  assign pulse_now = in_test && ((port.cg_en & edge_now) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_pending_q <= 1'b0;
    end else if (scan_entry) begin
      entry_pending_q <= 1'b1;
    end else if (pulse_now || !in_test) begin
      entry_pending_q <= 1'b0;
    end
  end

  first_shift_sees_scan_en :
  assert property (entry_pending_q && pulse_now |-> cell_scan_en);

  // A partition leaves mission values only in a run that a start began
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q <= 1'b0;
    end else if (start_taken) begin
      run_open_q <= 1'b1;
    end else if (at_done) begin
      run_open_q <= 1'b0;
    end
  end

  quiesce_rises_in_run :
  assert property ($rose(port.quiesce_req) |-> run_open_q);

  out_of_service_in_run :
  assert property ($rose(flags.out_of_service) |-> run_open_q);

  // Follow the reset handshake at the port since scan_en was last high. A
  // warm reset or a partition that breaks the four-phase order leaves it
  // unknown until scan_en or reset_req next rises. The last reset_req resets
  // high, so a request held through a warm reset is not taken as a new one.
  always_comb begin
    handshake_d = handshake_q;
    if (port.scan_en) begin
      handshake_d = HANDSHAKE_NONE;
    end else if (port.reset_req && !reset_req_q) begin
      handshake_d = part_reset_done ? HANDSHAKE_NONE : HANDSHAKE_REQUESTED;
    end else if (part_reset_done != reset_done_q && part_reset_done != reset_req_q) begin
      handshake_d = HANDSHAKE_UNKNOWN;
    end else begin
      case (handshake_q)
        HANDSHAKE_REQUESTED: begin
          if (!port.reset_req) begin
            handshake_d = HANDSHAKE_NONE;
          end else if (part_reset_done) begin
            handshake_d = HANDSHAKE_DONE_HIGH;
          end
        end
        HANDSHAKE_DONE_HIGH: begin
          if (!port.reset_req) begin
            handshake_d = part_reset_done ? HANDSHAKE_REQ_LOW : HANDSHAKE_COMPLETE;
          end
        end
        HANDSHAKE_REQ_LOW: begin
          if (!part_reset_done) begin
            handshake_d = HANDSHAKE_COMPLETE;
          end
        end
        default: begin
          handshake_d = handshake_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handshake_q <= HANDSHAKE_UNKNOWN;
      reset_req_q <= 1'b1;
      reset_done_q <= 1'b0;
      clamp_q <= 1'b0;
      freeze_q <= 1'b0;
    end else begin
      handshake_q <= handshake_d;
      reset_req_q <= port.reset_req;
      reset_done_q <= part_reset_done;
      clamp_q <= port.clamp;
      freeze_q <= guard_freeze;
    end
  end

  assign clamp_release = clamp_q && !port.clamp;

  clamp_release_after_reset :
  assert property (clamp_release && handshake_q != HANDSHAKE_UNKNOWN
                   |-> handshake_q == HANDSHAKE_COMPLETE);

  clamp_release_unfrozen :
  assert property (clamp_release |-> !freeze_q);

  // Count from an abort before the acknowledge until quiesce_req is
  // withdrawn, or until clamp and reset when the acknowledge won
  assign withdraw_target = (!port.quiesce_req && !flags.out_of_service) || abort_target ||
      flags.faulted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdraw_counting_q <= 1'b0;
      withdraw_count_q <= '0;
    end else if (withdraw_counting_q) begin
      if (withdraw_target || guard_freeze) begin
        withdraw_counting_q <= 1'b0;
      end else if (withdraw_count_q != '1) begin
        withdraw_count_q <= withdraw_count_q + 1'b1;
      end
    end else if (abort_run && quiesce_phase && !withdraw_target && !guard_freeze) begin
      withdraw_counting_q <= 1'b1;
      withdraw_count_q <= COUNT_W'(1);
    end
  end

  abort_withdraws_quiesce :
  assert property (withdraw_counting_q |-> int'(withdraw_count_q) <= int'(ABORT_BOUND));

  // Count the cycles in one sequencer state, the reset wait running on from
  // the raise into the high state. A timeout rewritten during a wait counts
  // at the largest value it had.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_code_q <= '0;
      at_start_q <= 1'b0;
      end_owed_q <= 1'b0;
      reset_raise_q <= 1'b0;
    end else begin
      state_code_q <= state_code;
      at_start_q <= at_start;
      end_owed_q <= end_owed;
      reset_raise_q <= reset_raise;
    end
  end

  assign stay_restart = (state_code != state_code_q) && !(reset_raise_q && reset_high);
  assign stay_timeout = quiesce_wait ? quiesce_timeout : reset_timeout;
  assign timeout_max = (stay_restart || stay_timeout > timeout_max_q) ? stay_timeout
      : timeout_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stay_q <= '0;
      timeout_max_q <= '0;
    end else if (!guard_freeze) begin
      stay_q <= stay_restart ? COUNT_W'(1) : (stay_q == '1) ? stay_q : stay_q + 1'b1;
      timeout_max_q <= timeout_max;
    end
  end

  // Every wait ends by its timeout. A clock change adds up to one reference
  // period, and the scan-enable settle takes less than that.
  always_comb begin
    if (quiesce_wait) begin
      stay_limit = {1'b0, timeout_max} + 1'b1;
    end else if (reset_wait) begin
      stay_limit = {1'b0, timeout_max} + (TIMEOUT_W + 1)'(REFERENCE_WAIT + 1);
    end else if (reference_wait) begin
      stay_limit = (TIMEOUT_W + 1)'(REFERENCE_WAIT);
    end else begin
      stay_limit = (TIMEOUT_W + 1)'(1);
    end
  end

  wait_within_timeout :
  assert property (!guard_freeze && !open_wait && !stay_restart && stay_q != '1
                   |-> int'(stay_q) < int'(stay_limit));

  // Every run end, a timeout included, reports done in the next cycle, and
  // so does an end that the guard kept through a warm reset
  assign run_end = (state_code != state_code_q) &&
      (at_done || (at_faulted && !at_start_q) || (at_start_q && end_owed_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_end_q <= 1'b0;
    end else begin
      run_end_q <= run_end;
    end
  end

  run_end_reported :
  assert property (done_valid == run_end_q);

  // Sequences worth seeing
  abort_counted :
  cover property (abort_counting_q && abort_target);

  frozen_out_of_service :
  cover property (guard_freeze && flags.out_of_service);

  clocks_restored_with_reset :
  cover property (cg_moved && port.cg_en == '1 && port.reset_req);

  quiesce_withdrawn_on_abort :
  cover property (withdraw_counting_q && withdraw_target && !flags.out_of_service);

  clamp_released_after_handshake :
  cover property (clamp_release && handshake_q == HANDSHAKE_COMPLETE);

  deepest_pipeline_reset :
  cover property ($rose(port.reset_req) && settle_depth == SE_DEPTH_W'(SE_DEPTH_MAX));

endmodule

bind blh_part_seq blh_part_seq_chk #(
    .REF_LATENCY(REF_LATENCY)
) part_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .guard_freeze(guard_freeze),
    .phase_ref(phase_ref),
    .guard_seq_state(guard_seq_state),
    .part_quiesce_ack(part_quiesce_ack),
    .part_reset_done(part_reset_done),
    .abort_run(ctrl.abort_run),
    .abort_window    ((state_q == SEQ_CLAMP) || (state_q == SEQ_SCAN_ENTRY) ||
                      (state_q == SEQ_TEST) || (state_q == SEQ_EXIT) ||
                      (state_q == SEQ_RESET_RAISE) || (state_q == SEQ_RESET_HIGH)),
    .exit_blocked((state_q == SEQ_EXIT) && reset_done_sync),
    .cg_from_sequencer(state_q != SEQ_TEST),
    .run_cfg(run_cfg),
    .recovering(recovering_q),
    .scan_entry(state_q == SEQ_SCAN_ENTRY),
    .in_test(state_q == SEQ_TEST),
    .quiesce_timeout(glb_cfg.quiesce_timeout),
    .reset_timeout(glb_cfg.reset_timeout),
    .start_taken((state_q == SEQ_IDLE) && ctrl.start),
    .state_code(state_q),
    .at_start(state_q == SEQ_START),
    .at_done(state_q == SEQ_DONE),
    .at_faulted(state_q == SEQ_FAULTED),
    .quiesce_phase((state_q == SEQ_QUIESCE_LOW) || (state_q == SEQ_QUIESCE)),
    .quiesce_wait((state_q == SEQ_QUIESCE_LOW) || (state_q == SEQ_QUIESCE) ||
                  (state_q == SEQ_RELEASE)),
    .reset_wait((state_q == SEQ_EXIT) || (state_q == SEQ_RESET_RAISE) ||
                (state_q == SEQ_RESET_HIGH) || (state_q == SEQ_RESET_LOW)),
    .reset_raise(state_q == SEQ_RESET_RAISE),
    .reset_high(state_q == SEQ_RESET_HIGH),
    .reference_wait((state_q == SEQ_CLAMP) || (state_q == SEQ_RECOVERY)),
    .open_wait((state_q == SEQ_IDLE) || (state_q == SEQ_TEST) || (state_q == SEQ_FAULTED)),
    .done_valid(seq_status.done.valid),
    .end_owed(guard_seq_end.valid)
);
