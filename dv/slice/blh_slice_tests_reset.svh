  // ---------------------------------------------------------------------------
  // Warm reset across the end of a run
  // ---------------------------------------------------------------------------

  // Cycles from a run end leaving the sequencer to sm_done (L) and to the
  // slice's fabric port, and from that port to sm_done, as the specification
  // gives them for run ends across a warm reset
  localparam int unsigned END_SEQ_TO_DONE = FABRIC_ROUND_TRIP / 2 + UNIT_PORT_STAGES + 2;
  localparam int unsigned END_SEQ_TO_PORT = 2;
  localparam int unsigned END_PORT_TO_DONE = END_SEQ_TO_DONE - END_SEQ_TO_PORT;

  // Cycles from the first unfrozen cycle to a kept end at the fabric port. The
  // end reaches sm_done L + 1 cycles after that cycle.
  localparam int unsigned END_THAW_TO_PORT = END_SEQ_TO_DONE + 1 - END_PORT_TO_DONE;

  // Core reset widths of the sweep: one cycle, and longer than the freeze lead
  localparam int unsigned END_RESET_SHORT = 1;
  localparam int unsigned END_RESET_LONG = RESET_FREEZE_LEAD + 3;

  // Ways a run of the slice can end
  typedef enum int {
    END_PASS,
    END_FAIL,
    END_ABORTED,
    END_BUDGET,
    END_QUIESCE_TIMEOUT,
    END_RESET_TIMEOUT,
    END_ACK_STUCK,
    END_RECOVERED
  } end_kind_e;

  // Outcomes of one swept warm reset
  typedef enum int {
    OUTCOME_SHOWN,
    OUTCOME_RESENT,
    OUTCOME_KEPT,
    OUTCOME_RECOVERY,
    OUTCOME_DROPPED
  } end_outcome_e;

  int unsigned outcome_counts[END_RECOVERED+1][OUTCOME_DROPPED+1];

  // An end that left the slice in cycle end_cycle reached sm_done if the
  // internal reset of the last warm reset asserted after that
  function bit end_reaches_done(longint end_cycle);
    return end_cycle + longint'(END_PORT_TO_DONE) < env.fabric.reset_cycle;
  endfunction

  // Ends at the fabric port that reach sm_done, leaving out copies that the
  // last warm reset cleared between the port and sm_done
  function void ends_at_done(ref blh_slice_done_t delivered[$]);
    delivered.delete();
    foreach (env.fabric.dones[i]) begin
      if (env.fabric.done_cycles[i] >= env.fabric.reset_cycle ||
          end_reaches_done(env.fabric.done_cycles[i])) begin
        delivered.push_back(env.fabric.dones[i]);
      end
    end
  endfunction

  // Result the run gives without a warm reset, from the model or the kind
  function int end_expected_result(end_kind_e kind, blh_slice_run run);
    case (kind)
      END_ABORTED: return int'(RESULT_ABORTED);
      END_BUDGET: return int'(RESULT_BUDGET);
      END_QUIESCE_TIMEOUT: return int'(RESULT_QUIESCE_TIMEOUT);
      END_RESET_TIMEOUT: return int'(RESULT_RESET_TIMEOUT);
      END_ACK_STUCK: return int'(RESULT_ACK_STUCK);
      END_RECOVERED: return int'(RESULT_RECOVERED);
      default: return int'(run.model.result);
    endcase
  endfunction

  // Result of a run kept in its release wait, which skips the quiesce_ack check
  function int end_release_result(end_kind_e kind, blh_slice_run run);
    return (kind == END_ACK_STUCK) ? int'(run.model.result) : end_expected_result(kind, run);
  endfunction

  // Wait up to limit cycles for a condition on the ports, noting a clamp
  task end_wait_port(int unsigned what, int unsigned limit, inout bit clamp_seen, output bit seen);
    bit last_quiesce;
    bit last_reset;
    seen = 0;
    last_quiesce = vif.quiesce_req;
    last_reset = vif.reset_req;
    for (int unsigned count = 0; count < limit; count++) begin
      env.wait_cycles(1);
      clamp_seen |= vif.clamp;
      case (what)
        0: seen = vif.quiesce_req && !last_quiesce;
        1: seen = vif.reset_req && !last_reset;
        default: seen = env.monitor.shifts > 2;
      endcase
      last_quiesce = vif.quiesce_req;
      last_reset = vif.reset_req;
      if (seen) return;
    end
  endtask

  // Start a run that ends the given way, and return in the cycle of its
  // anchor: the rise of quiesce_req for a quiesce timeout, and otherwise the
  // rise of reset_req that starts the exit
  task end_start(end_kind_e kind, string name, output blh_slice_run run, output longint anchor,
                 output bit clamp_seen);
    blh_tb_part_knobs_t knobs;
    bit seen;
    knobs = vif.knobs;
    knobs.fence = HANDSHAKE_DEFAULT;
    knobs.reset = HANDSHAKE_DEFAULT;
    knobs.reset.rise_latency = 16'd5;
    knobs.reset.fall_latency = 16'd5;
    knobs.fence.fall_latency = 16'd6;
    knobs.fence.never_rise = (kind == END_QUIESCE_TIMEOUT);
    knobs.fence.never_fall = (kind == END_ACK_STUCK);
    knobs.reset.never_rise = (kind == END_RESET_TIMEOUT);
    vif.knobs = knobs;
    vif.glb_cfg.quiesce_timeout = 16'd30;
    vif.glb_cfg.reset_timeout = 16'd40;
    env.fabric.table_latency_min = 2;
    env.fabric.table_latency_max = 2;
    env.fabric.credit_delay_min = 3;
    env.fabric.credit_delay_max = 3;

    run = env.new_run(name, 1, 2, 4);
    if (kind == END_FAIL) run.golden_flip = 16'b1;
    run.compute();
    clamp_seen = 0;
    anchor = -1;
    env.start_run(run);

    // Abort, or start a recovery, in mid-shift
    if (kind == END_ABORTED || kind == END_BUDGET || kind == END_RECOVERED) begin
      end_wait_port(2, 20000, clamp_seen, seen);
      if (!seen) begin
        blh_slice_log::error($sformatf("%s: the run never reached its third shift", name));
        return;
      end
      if (kind == END_RECOVERED) begin
        apply_warm_reset(END_RESET_LONG);
      end else begin
        env.fabric.abort_request = 1;
        env.fabric.abort_budget_request = (kind == END_BUDGET);
      end
    end

    end_wait_port((kind == END_QUIESCE_TIMEOUT) ? 0 : 1, 20000, clamp_seen, seen);
    if (!seen) begin
      blh_slice_log::error($sformatf("%s: the anchor of the run's end never came", name));
      return;
    end
    anchor = env.now;
  endtask

  // Return the slice to power-on state for the next run
  task end_cleanup();
    restore_defaults();
    env.power_on();
    env.fabric.clear_observations();
    env.check_counters();
  endtask

  // Run without a warm reset; return the cycles from the anchor to the end at
  // the fabric port
  task end_reference(end_kind_e kind, output longint distance);
    blh_slice_run run;
    longint anchor;
    bit clamp_seen;
    bit seen;
    string name;
    name = $sformatf("reset_end_%s_reference", kind.name());
    blh_slice_log::context_name = name;
    distance = -1;
    end_start(kind, name, run, anchor, clamp_seen);
    if (anchor >= 0) begin
      env.wait_done(20000, seen);
      if (seen) begin
        distance = env.fabric.done_cycles[0] - anchor;
        if (int'(env.fabric.dones[0].result) != end_expected_result(kind, run)) begin
          blh_slice_log::error($sformatf(
                               "%s ended with %s, expected %0d",
                               name,
                               env.fabric.dones[0].result.name(),
                               end_expected_result(kind, run)
                               ));
        end
      end
      env.wait_cycles(300);
      if (env.fabric.dones.size() != 1) begin
        blh_slice_log::error($sformatf("%s: %0d ends", name, env.fabric.dones.size()));
      end
    end
    end_cleanup();
  endtask

  // Warm reset whose internal reset asserts offset cycles after the end
  // leaves the sequencer, with the outcome checked against the specification
  task end_sweep_at(end_kind_e kind, longint distance, int offset, int unsigned width);
    blh_slice_run run;
    blh_tb_part_knobs_t knobs;
    longint anchor;
    longint port_cycle;
    longint leave_cycle;
    longint reset_target;
    longint request_cycle;
    longint frozen_cycle;
    bit clamp_seen;
    bit frozen_clamp;
    bit frozen_quiesce;
    bit out_of_service;
    end_outcome_e outcome;
    int expected;
    blh_slice_done_t delivered[$];
    longint delivered_cycles[$];
    string name;
    name = $sformatf("reset_end_%s_width_%0d_offset_%0d", kind.name(), width, offset);
    blh_slice_log::context_name = name;
    end_start(kind, name, run, anchor, clamp_seen);
    if (anchor < 0) begin
      end_cleanup();
      return;
    end

    // Place the internal reset. The testbench drives the freeze a cycle after
    // the request and asserts the reset the freeze lead and a cycle later.
    port_cycle = anchor + distance;
    leave_cycle = port_cycle - longint'(END_SEQ_TO_PORT);
    reset_target = leave_cycle + longint'(offset);
    request_cycle = reset_target - longint'(RESET_FREEZE_LEAD + 1) - 1;
    if (request_cycle < env.now) begin
      blh_slice_log::error($sformatf("%s: the anchor comes too late to place the reset", name));
      end_cleanup();
      return;
    end
    while (env.now < request_cycle) begin
      env.wait_cycles(1);
      clamp_seen |= vif.clamp;
    end
    knobs = vif.knobs;
    knobs.cg_check_off = 1'b1;
    vif.knobs = knobs;
    vif.cfg_stop = 1'b1;
    env.monitor.stop();
    env.fabric.warm_reset(width);

    // Take the values the guard holds in the first frozen cycle at the slice
    env.wait_cycles(1 + blh_slice_fabric::FREEZE_TRANSIT);
    frozen_cycle = env.now;
    frozen_clamp = vif.clamp;
    frozen_quiesce = vif.quiesce_req;
    while (env.fabric.warm_reset_busy()) env.wait_cycles(1);
    env.wait_cycles(2);
    knobs = vif.knobs;
    knobs.cg_check_off = 1'b0;
    vif.knobs = knobs;
    if (env.fabric.reset_cycle != reset_target ||
        frozen_cycle != env.monitor.freeze_start ||
        frozen_cycle != reset_target - longint'(SLICE_FREEZE_LEAD)) begin
      blh_slice_log::error($sformatf(
                           "%s: reset in cycle %0d and freeze seen in %0d, placed for %0d",
                           name,
                           env.fabric.reset_cycle,
                           frozen_cycle,
                           reset_target
                           ));
    end

    // Let the slice settle: idle, released or faulted, and nothing kept
    for (int unsigned count = 0; count < 3000; count++) begin
      env.wait_cycles(1);
      if (!vif.up.status.busy && !vif.up.status.guarded && !vif.up.status.recovering) break;
    end
    env.wait_cycles(40);

    // Count the ends that reach sm_done, leaving out copies that the reset
    // cleared between the fabric port and sm_done
    foreach (env.fabric.dones[i]) begin
      if (env.fabric.done_cycles[i] >= env.fabric.reset_cycle ||
          end_reaches_done(env.fabric.done_cycles[i])) begin
        delivered.push_back(env.fabric.dones[i]);
        delivered_cycles.push_back(env.fabric.done_cycles[i]);
      end
    end

    // Expect exactly one end, or none where the reset drops the run
    out_of_service = frozen_clamp || (clamp_seen && frozen_quiesce);
    if (leave_cycle <= frozen_cycle) begin
      expected = end_expected_result(kind, run);
      outcome = end_reaches_done(port_cycle) ? OUTCOME_SHOWN : OUTCOME_RESENT;
      if (port_cycle < env.fabric.reset_cycle && (env.fabric.done_cycles.size() == 0 ||
                                                  env.fabric.done_cycles[0] != port_cycle)) begin
        blh_slice_log::error($sformatf(
                             "%s: no end at the fabric port in cycle %0d as in the run without a reset",
                             name,
                             port_cycle
                             ));
      end
    end else if (out_of_service) begin
      expected = int'((kind == END_RESET_TIMEOUT) ? RESULT_RESET_TIMEOUT : RESULT_RECOVERED);
      outcome  = OUTCOME_RECOVERY;
    end else if (clamp_seen && !frozen_quiesce) begin
      expected = end_release_result(kind, run);
      outcome  = OUTCOME_KEPT;
    end else begin
      expected = -1;
      outcome  = OUTCOME_DROPPED;
    end
    outcome_counts[int'(kind)][int'(outcome)]++;
    blh_slice_log::info($sformatf(
                        "%s: %s, %0d ends at sm_done, first %s",
                        name,
                        outcome.name(),
                        delivered.size(),
                        (delivered.size() > 0) ? delivered[0].result.name() : "none"
                        ));
    if (expected < 0 && delivered.size() != 0) begin
      blh_slice_log::error($sformatf(
                           "%s: %0d ends for a run that the reset drops, first %s",
                           name,
                           delivered.size(),
                           delivered[0].result.name()
                           ));
    end else if (expected >= 0 && delivered.size() != 1) begin
      blh_slice_log::error($sformatf(
                           "%s: %0d ends at sm_done, expected exactly one (%s)",
                           name,
                           delivered.size(),
                           outcome.name()
                           ));
    end else if (expected >= 0 && int'(delivered[0].result) != expected) begin
      blh_slice_log::error($sformatf(
                           "%s: end %s, expected %0d (%s)",
                           name,
                           delivered[0].result.name(),
                           expected,
                           outcome.name()
                           ));
    end

    // A kept end leaves the slice a fixed time after the thaw, with its bitmap
    if ((outcome == OUTCOME_RESENT || outcome == OUTCOME_KEPT) && delivered.size() == 1) begin
      if (delivered_cycles[0] != env.fabric.guard_thaw_cycle() + longint'(END_THAW_TO_PORT)) begin
        blh_slice_log::error($sformatf(
                             "%s: kept end at the fabric port %0d cycles after the thaw",
                             name,
                             delivered_cycles[0] - env.fabric.guard_thaw_cycle()
                             ));
      end
      if ((kind == END_PASS || kind == END_FAIL) &&
          delivered[0].fail_bitmap[1:0] != run.model.fail_bitmap[1:0]) begin
        blh_slice_log::error($sformatf(
                             "%s: kept end with bitmap %b, the model gives %b",
                             name,
                             delivered[0].fail_bitmap[1:0],
                             run.model.fail_bitmap[1:0]
                             ));
      end
    end
    end_cleanup();
  endtask

  // Sweep a short and a long warm reset across the end of every kind of run
  task reset_end_sweep();
    end_kind_e kinds[$];
    int unsigned widths[2];
    widths = '{END_RESET_SHORT, END_RESET_LONG};
    kinds = '{
        END_PASS,
        END_FAIL,
        END_ABORTED,
        END_BUDGET,
        END_QUIESCE_TIMEOUT,
        END_RESET_TIMEOUT,
        END_ACK_STUCK,
        END_RECOVERED
    };
    env.power_on();
    foreach (kinds[k]) begin
      longint distance;
      longint repeated;
      end_reference(kinds[k], distance);
      end_reference(kinds[k], repeated);
      blh_slice_log::context_name = "reset_end_sweep";
      blh_slice_log::info($sformatf(
                          "%s: end at the fabric port %0d cycles after the anchor",
                          kinds[k].name(),
                          distance
                          ));
      if (distance < 0 || repeated != distance) begin
        blh_slice_log::error($sformatf(
                             "%s: anchor to end %0d and %0d cycles in two runs",
                             kinds[k].name(),
                             distance,
                             repeated
                             ));
        continue;
      end
      foreach (widths[w]) begin
        for (int offset = -int'(FABRIC_ROUND_TRIP); offset <= int'(FABRIC_ROUND_TRIP) + 8; offset++) begin
          end_sweep_at(kinds[k], distance, offset, widths[w]);
        end
      end

      // Every kind must show its end before the reset and send it again after it
      if (outcome_counts[int'(kinds[k])][OUTCOME_SHOWN] == 0 || outcome_counts[int'(kinds[k])][OUTCOME_RESENT] == 0) begin
        blh_slice_log::error($sformatf(
                             "%s: the sweep missed an end shown before the reset or sent after it",
                             kinds[k].name()
                             ));
      end
      blh_slice_log::info($sformatf(
                          "%s: shown %0d, sent again %0d, kept in release %0d, recovery %0d, dropped %0d",
                          kinds[k].name(),
                          outcome_counts[int'(kinds[k])][OUTCOME_SHOWN],
                          outcome_counts[int'(kinds[k])][OUTCOME_RESENT],
                          outcome_counts[int'(kinds[k])][OUTCOME_KEPT],
                          outcome_counts[int'(kinds[k])][OUTCOME_RECOVERY],
                          outcome_counts[int'(kinds[k])][OUTCOME_DROPPED]
                          ));
    end
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 4;
    env.fabric.credit_delay_min = 1;
    env.fabric.credit_delay_max = 6;
  endtask
