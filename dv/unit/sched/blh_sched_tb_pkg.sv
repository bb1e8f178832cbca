// Scheduler testbench classes

package blh_sched_tb_pkg;

  import blh_build_pkg::*;
  import blh_pkg::*;

  localparam int unsigned P = NUM_PARTITIONS;

  // Cycles the scheduler may take to act on an input
  localparam int unsigned DECISION_LATENCY = 6;

  // A PART_COST priority write ranks the decisions on a request that is high
  // in the cycle before the write completes, a cycle ahead of a BUDGET write.
  // Behind the scheduler's port register the new priority ranks every
  // admission, hold and resume shown from the third cycle on.
  localparam int unsigned PRIO_LEAD = 1;
  localparam int unsigned PRIO_LATENCY = 3;

  // After reset a slice shows a free status until its own reset has released
  // and the status has crossed the fabric. The testbench fabric adds
  // FABRIC_PORT_STAGES + FABRIC_STAGES + 2 cycles, so the first true status
  // arrives a round trip plus two cycles after the central reset releases.
  localparam int unsigned STATUS_LAG = FABRIC_PORT_STAGES + FABRIC_STAGES + 2;

  // Cycles between the first status after reset and a kept run end
  localparam int unsigned KEPT_END_LEAD = 6;

  `include "blh_unit_random.svh"

  // Behaviour knobs shared by the stubs
  class sched_knobs;
    int unsigned run_min = 30;
    int unsigned run_max = 200;
    int unsigned exit_min = 2;
    int unsigned exit_max = 12;
    int unsigned stop_delay_max = 8;
    int unsigned ready_percent = 60;
    int unsigned snap_delay_min = 2;
    int unsigned snap_delay_max = 20;
    int unsigned crc_percent = 0;
    int unsigned config_percent = 0;
    int unsigned fail_percent = 20;
    int unsigned reset_timeout_percent = 0;
    int unsigned report_hold_min = 1;
    int unsigned report_hold_max = 30;
    bit [P-1:0] report_block = '0;
    bit [P-1:0] active = '1;
    bit [P-1:0] always_fail = '0;
  endclass

  // Slice seen through the fabric
  class sched_slice_stub;
    typedef enum {
      SLICE_IDLE,
      SLICE_RUN,
      SLICE_EXIT,
      SLICE_FAULTED,
      SLICE_RECOVER
    } slice_state_e;

    virtual blh_sched_if vif;
    sched_knobs knobs;
    int unsigned part;
    slice_state_e state;
    int unsigned remaining;
    int unsigned exit_left;
    int unsigned stop_delay;
    bit hold_seen;
    bit stopped;
    bit recovering;
    bit recover_seen;
    bit kept_pending;
    int unsigned kept_left;
    blh_result_e kept_result;
    blh_result_e result;
    int unsigned starts;
    int unsigned dones;
    int unsigned budget_aborts;
    int unsigned user_aborts;
    int unsigned errors;
    longint unsigned stop_cycle;
    longint unsigned cycle;
    int unsigned quiet;

    function new(virtual blh_sched_if vif, sched_knobs knobs, int unsigned part);
      this.vif   = vif;
      this.knobs = knobs;
      this.part  = part;
      clear();
    endfunction

    function void clear();
      state = SLICE_IDLE;
      remaining = 0;
      exit_left = 0;
      stop_delay = 0;
      hold_seen = 0;
      stopped = 0;
      recovering = 0;
      recover_seen = 0;
      kept_pending = 0;
      kept_left = 0;
      kept_result = RESULT_PASS;
      result = RESULT_PASS;
      quiet = STATUS_LAG;
    endfunction

    // Start in recovery, as after a warm reset in mid-run
    function void begin_recovery();
      state = SLICE_RECOVER;
      recovering = 1;
      exit_left = draw(20, 80);
    endfunction

    // Start faulted with a run end kept through a warm reset, and send that
    // end after the given number of cycles. A recover that comes first is
    // carried out after it.
    function void keep_end(blh_result_e kept, int unsigned delay);
      state = SLICE_FAULTED;
      kept_pending = 1;
      kept_result = kept;
      kept_left = delay;
    endfunction

    // End the run through the exit in the given number of cycles, held or not
    function void end_run(int unsigned exit_cycles);
      state = SLICE_EXIT;
      stopped = 0;
      result = RESULT_PASS;
      exit_left = exit_cycles;
    endfunction

    function bit shifting();
      return (state == SLICE_RUN) && !stopped;
    endfunction

    function blh_result_e run_result();
      if (knobs.always_fail[part] || chance(knobs.fail_percent)) begin
        if (chance(knobs.reset_timeout_percent)) begin
          return RESULT_RESET_TIMEOUT;
        end
        return chance(80) ? RESULT_FAIL : RESULT_QUIESCE_TIMEOUT;
      end
      return RESULT_PASS;
    endfunction

    function void step();
      blh_slice_ctrl_t   ctrl;
      blh_slice_status_t status;
      ctrl   = vif.slice_ctrl[part];
      status = '0;
      cycle++;

      case (state)
        SLICE_IDLE: begin
          if (ctrl.start) begin
            state = SLICE_RUN;
            remaining = draw(knobs.run_min, knobs.run_max);
            result = run_result();
            hold_seen = 0;
            stopped = 0;
            starts++;
          end
        end
        SLICE_RUN: begin
          if (ctrl.start) begin
            $display("ERROR: slice %0d: start while running", part);
            errors++;
          end
          if (ctrl.abort_run) begin
            result = ctrl.abort_budget ? RESULT_BUDGET : RESULT_ABORTED;
            if (ctrl.abort_budget) begin
              budget_aborts++;
            end else begin
              user_aborts++;
            end
            state = SLICE_EXIT;
            stopped = 0;
            exit_left = draw(knobs.exit_min, knobs.exit_max);
          end else if (ctrl.hold) begin
            if (!hold_seen) begin
              hold_seen  = 1;
              stop_delay = draw(0, knobs.stop_delay_max);
            end
            if (stop_delay != 0) begin
              stop_delay--;
              if (remaining > 1) begin
                remaining--;
              end
            end else if (!stopped) begin
              stopped = 1;
              stop_cycle = cycle;
            end
          end else begin
            hold_seen = 0;
            stopped   = 0;
            remaining--;
            if (remaining == 0) begin
              state = SLICE_EXIT;
              exit_left = draw(knobs.exit_min, knobs.exit_max);
            end
          end
        end
        SLICE_EXIT, SLICE_RECOVER: begin
          if (ctrl.start) begin
            $display("ERROR: slice %0d: start while ending", part);
            errors++;
          end
          if (exit_left != 0) begin
            exit_left--;
          end else begin
            status.done.valid = 1'b1;
            if (state == SLICE_RECOVER) begin
              result = chance(knobs.reset_timeout_percent) ? RESULT_RESET_TIMEOUT :
                  RESULT_RECOVERED;
            end
            status.done.result = result;
            status.done.fail_bitmap = (result == RESULT_FAIL) ? 16'h0004 : '0;
            dones++;
            recovering = 0;
            state = (result == RESULT_RESET_TIMEOUT) ? SLICE_FAULTED : SLICE_IDLE;
          end
        end
        default: begin
          if (ctrl.start) begin
            $display("ERROR: slice %0d: start while faulted", part);
            errors++;
          end
          if (ctrl.recover) begin
            recover_seen = 1;
          end
          if (kept_pending) begin
            if (kept_left != 0) begin
              kept_left--;
            end else begin
              status.done.valid = 1'b1;
              status.done.result = kept_result;
              dones++;
              kept_pending = 0;
            end
          end else if (recover_seen) begin
            recover_seen = 0;
            state = SLICE_RECOVER;
            exit_left = draw(knobs.exit_min, knobs.exit_max);
          end
        end
      endcase

      status.busy = (state == SLICE_RUN) || (state == SLICE_EXIT) || (state == SLICE_RECOVER);
      status.stopped = stopped;
      status.faulted = (state == SLICE_FAULTED);
      status.recovering = recovering;
      status.guarded = recovering || kept_pending;
      status.out_of_service = status.busy || status.faulted;

      // Show a free slice until the status has come back after reset
      if (quiet != 0) begin
        quiet--;
        status = '0;
      end
      vif.slice_status[part] <= status;
    endfunction

  endclass

  // Access side: configuration, commands and the snapshot engine
  class sched_access_stub;
    virtual blh_sched_if vif;
    sched_knobs knobs;
    bit busy;
    bit request_taken;
    int unsigned part;
    int unsigned countdown;
    blh_snap_status_e outcome;
    blh_snap_status_e last_outcome[P];
    int unsigned accepted[P];
    int unsigned errors;

    function new(virtual blh_sched_if vif, sched_knobs knobs);
      this.vif = vif;
      this.knobs = knobs;
      busy = 0;
      request_taken = 0;
      for (int unsigned p = 0; p < P; p++) begin
        last_outcome[p] = SNAP_OK;
        accepted[p] = 0;
      end
    endfunction

    function void step();
      blh_snap_rsp_t rsp;
      logic taken;
      rsp = '0;

      // Take a request once, showing it taken for one cycle. The scheduler
      // holds the request until it sees that, and a request still held
      // after it was taken is the same request.
      taken = 1'b0;
      if (!vif.snap_req.valid) begin
        request_taken = 0;
      end
      if (vif.snap_req.valid && !request_taken && chance(knobs.ready_percent)) begin
        taken = 1'b1;
        request_taken = 1;
        if (busy) begin
          $display("ERROR: access: second snapshot before the first answered");
          errors++;
        end
        busy = 1;
        part = vif.snap_req.partition;
        accepted[part]++;
        countdown = draw(knobs.snap_delay_min, knobs.snap_delay_max);
        if (chance(knobs.crc_percent)) begin
          outcome = SNAP_CRC;
        end else if (chance(knobs.config_percent)) begin
          outcome = SNAP_CONFIG;
        end else begin
          outcome = SNAP_OK;
        end
      end else if (busy) begin
        if (countdown != 0) begin
          countdown--;
        end else begin
          rsp.valid = 1'b1;
          rsp.partition = PART_W'(part);
          rsp.status = outcome;
          last_outcome[part] = outcome;
          busy = 0;
        end
      end

      vif.snap_rsp   <= rsp;
      vif.snap_taken <= taken;
    endfunction

  endclass

  // Diag side: fault report slots
  class sched_diag_stub;
    virtual blh_sched_if vif;
    sched_knobs knobs;
    bit [P-1:0] pending;
    blh_slice_status_t status_q[P];
    blh_run_end_t end_q;
    int unsigned release_left[P];
    int unsigned reports[P];
    int unsigned errors;

    function new(virtual blh_sched_if vif, sched_knobs knobs);
      this.vif = vif;
      this.knobs = knobs;
      pending = '0;
      end_q = '0;
      for (int unsigned p = 0; p < P; p++) begin
        status_q[p] = '0;
        release_left[p] = 0;
        reports[p] = 0;
      end
    endfunction

    function void take_report(int unsigned p);
      if (pending[p]) begin
        $display("ERROR: diag: report of partition %0d arrived while its last one waits", p);
        errors++;
      end
      pending[p] = 1;
      reports[p]++;
      release_left[p] = draw(knobs.report_hold_min, knobs.report_hold_max);
    endfunction

    function void step();
      // Release waiting reports
      for (int unsigned p = 0; p < P; p++) begin
        if (pending[p] && !knobs.report_block[p]) begin
          if (release_left[p] != 0) begin
            release_left[p]--;
          end else begin
            pending[p] = 0;
          end
        end
      end

      // New reports from both kinds of run end, seen behind the port
      // registers of Diag
      for (int unsigned p = 0; p < P; p++) begin
        blh_slice_done_t done;
        done = status_q[p].done;
        if (done.valid && (done.result != RESULT_PASS)) begin
          take_report(p);
        end
        status_q[p] = vif.sched_status[p];
      end
      if (end_q.valid && end_q.admitted && (end_q.result != RESULT_PASS)) begin
        take_report(end_q.partition);
      end
      end_q = vif.diag_end;

      vif.report_pending <= pending;
    endfunction

  endclass

  `include "blh_sched_scoreboard.svh"
  `include "blh_sched_test.svh"
  `include "blh_sched_rerequest.svh"
  `include "blh_sched_cancel_request.svh"
  `include "blh_sched_prio_write.svh"

endpackage
