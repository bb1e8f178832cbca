// Reset tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_reset(output bit handled);
  handled = 1;
  case (name)
    "reset_por": reset_por();
    "reset_warm": reset_warm();
    "reset_trst": reset_trst();
    "reset_warm_short": reset_warm_short();
    "reset_warm_snapshot": reset_warm_snapshot();
    "reset_warm_faulted": reset_warm_faulted();
    default: handled = 0;
  endcase
endtask

// ---------------------------------------------------------------------------
// Warm-reset edges
// ---------------------------------------------------------------------------

// Edges of a warm reset, numbered from the first that samples rst_n low. The
// freeze reaches the slices through the reach stages, so every step from the
// freeze on moves with their count. A sample taken j cycles after rst_n
// falls shows the cycle after edge j.
localparam int REACH_STAGES = int'(blh_pkg::FABRIC_STAGES);
localparam int WARM_FREEZE_EDGE = 3 + REACH_STAGES;
localparam int WARM_RESET_EDGE = 5 + REACH_STAGES;

// Smallest edge H', and the edge after H' past which the guard thaws
localparam int WARM_SHORT_EDGE = 4 + REACH_STAGES;
localparam int WARM_THAW_AFTER_HIGH = (REACH_STAGES <= 2) ? 8 : 6 + REACH_STAGES;

// Cycles L from the cycle in which an end leaves the sequencer to its
// sm_done, the last edge k of an end that the guard keeps, and the edge
// after H' at which a kept end shows, L + 1 cycles after the first unfrozen
// cycle
localparam int WARM_END_LENGTH =
    int'(blh_pkg::FABRIC_ROUND_TRIP / 2 + blh_pkg::UNIT_PORT_STAGES + 2);
localparam int WARM_KEPT_LAST_EDGE = WARM_END_LENGTH + 4 + REACH_STAGES;
localparam int WARM_KEPT_AFTER_HIGH = WARM_THAW_AFTER_HIGH + WARM_END_LENGTH + 2;

// Edge H' of a pulse of width cycles, the larger of H = width + 1 and 4 + S
function int warm_edge_high(int width);
  return (width + 1 > WARM_SHORT_EDGE) ? width + 1 : WARM_SHORT_EDGE;
endfunction

// ---------------------------------------------------------------------------
// Partition phases
// ---------------------------------------------------------------------------

localparam int unsigned PHASE_SHIFT = 0;
localparam int unsigned PHASE_CAPTURE = 1;
localparam int unsigned PHASE_QUIESCE = 2;
localparam int unsigned PHASE_RESET_WAIT = 3;
localparam int unsigned PHASE_RESET_FALL = 4;
localparam int unsigned PHASE_RERUN = 5;
localparam int unsigned RESET_RECOVERED = 8;
localparam bit [15:0] REG_RERUN_LIMIT = 16'h004C;

// The large build simulates slowly, so its tests take fewer steps
localparam bit FULL_SIZE = (PARTS <= 4);

// Return 1 while partition p is in the phase
function bit in_phase(int unsigned p, int unsigned phase);
  int unsigned index = env.scoreboard.shift_index[p];
  blh_run_model model = env.scoreboard.expected[p];
  case (phase)
    PHASE_SHIFT:
    return env.part_vif.scan_en[p] && env.part_vif.clamp[p] && index >= 3 && model != null &&
        index + 8 < model.shifts.size();
    PHASE_CAPTURE:
    return env.part_vif.clamp[p] && !env.part_vif.scan_en[p] && !env.part_vif.reset_req[p] &&
        env.part_vif.capture_edge[p] && model != null && index >= env.part_vif.knobs[p].chain_len
        && index + 8 < model.shifts.size();
    PHASE_QUIESCE: return env.part_vif.quiesce_req[p] && !env.part_vif.quiesce_ack[p];
    PHASE_RESET_WAIT: return env.part_vif.reset_req[p] && !env.part_vif.reset_done[p];
    PHASE_RESET_FALL:
    return !env.part_vif.reset_req[p] && env.part_vif.reset_done[p] && env.part_vif.clamp[p];
    PHASE_RERUN:
    return env.part_vif.scan_en[p] && model != null && index < model.shifts.size() &&
        model.shifts[index].pass == PASS_RERUN && index + 4 < model.shifts.size();
    default: return 0;
  endcase
endfunction

// Wait until every listed partition is in its phase in one cycle
task wait_phases(int unsigned parts[$], int unsigned phases[$], int unsigned limit,
                 output bit reached);
  reached = 0;
  for (int unsigned count = 0; count < limit; count++) begin
    bit all = 1;
    foreach (parts[i]) all &= in_phase(parts[i], phases[i]);
    if (all) begin
      reached = 1;
      return;
    end
    env.wait_cycles(1);
  end
  foreach (parts[i]) begin
    blh_top_log::error($sformatf(
                       "partition %0d not in phase %0d: quiesce %b/%b clamp %b scan_en %b reset %b/%b shifts %0d",
                       parts[i],
                       phases[i],
                       env.part_vif.quiesce_req[parts[i]],
                       env.part_vif.quiesce_ack[parts[i]],
                       env.part_vif.clamp[parts[i]],
                       env.part_vif.scan_en[parts[i]],
                       env.part_vif.reset_req[parts[i]],
                       env.part_vif.reset_done[parts[i]],
                       env.scoreboard.shift_index[parts[i]]
                       ));
  end
endtask

// Set the fence and reset-controller latencies of a partition
function void set_handshakes(int unsigned p, int unsigned fence_rise = 2, int unsigned fence_fall = 2,
                             int unsigned reset_rise = 2, int unsigned reset_fall = 2,
                             bit reset_never_rise = 0);
  blh_tb_part_knobs_t knobs = env.part_vif.knobs[p];
  knobs.fence.rise_latency = 16'(fence_rise);
  knobs.fence.fall_latency = 16'(fence_fall);
  knobs.reset.rise_latency = 16'(reset_rise);
  knobs.reset.fall_latency = 16'(reset_fall);
  knobs.reset.never_rise = reset_never_rise;
  env.part_vif.knobs[p] = knobs;
endfunction

// A BIST run with every domain at 1:1, launch and capture, and random table controls
function blh_top_run phase_run(int unsigned p, int unsigned intervals, int unsigned patterns,
                               int unsigned length);
  blh_top_run run = generic_run(p, intervals, patterns, patterns, length, 0);
  run.random_table(intervals, patterns, patterns, 1);
  run.random_weights();
  run.cfg.dead_pre  = 2;
  run.cfg.dead_post = 1;
  for (int unsigned d = 0; d < DOMAINS; d++) run.cfg.pulses[d] = 2;
  return run;
endfunction

// Compute, program and request a run
task launch(blh_top_run run, bit strict = 1);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.arm(run, strict);
  env.sm.request(run.partition);
endtask

// Wait for a run's normal end and check it against the model
task finish_run(blh_top_run run, int unsigned limit = 200000);
  blh_top_done_t done;
  bit seen;
  int unsigned result = run.model.outcome(run.expected_crc);
  env.wait_done(run.partition, limit, done, seen);
  if (seen) begin
    blh_top_log::check($sformatf("partition %0d sm_result", run.partition), done.result, result);
    env.wait_released(run.partition);
    env.scoreboard.check_complete(run.partition);
  end
  env.disarm(run.partition);
  env.check_outcome(run, result);
endtask

// Make IRQ_STATUS.done and irq high with a cancelled request
task raise_irq(int unsigned p);
  blh_top_done_t done;
  bit seen;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
  env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
  env.wait_done(p, 2000, done, seen);
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
  env.wait_cycles(4);
  if (!env.sm.vif.irq) blh_top_log::error("irq low before the reset");
endtask

// ---------------------------------------------------------------------------
// Background register traffic on both ports
// ---------------------------------------------------------------------------

bit background_on;
bit apb_traffic_running;
bit tap_traffic_running;
int unsigned apb_traffic_ops;
int unsigned tap_traffic_ops;
int unsigned tap_traffic_refused;
int unsigned warm_generation;
bit warm_active;

// Return 1 if no warm reset touched the time since a generation was taken
function bit undisturbed(int unsigned generation, bit quiet);
  return quiet && !warm_active && generation == warm_generation;
endfunction

task apb_traffic();
  apb_traffic_running = 1;
  while (background_on) begin
    bit [31:0] value = $urandom & 32'hFF_FFFF;
    bit [31:0] word;
    int unsigned generation = warm_generation;
    bit quiet = !warm_active;
    env.apb.write(REG_RERUN_LIMIT, value);
    env.apb.read(REG_RERUN_LIMIT, word);
    if (undisturbed(generation, quiet)) begin
      blh_top_log::check("RERUN_LIMIT read back over APB", word, value);
    end else if (word != value && word != 32'hFF_FFFF) begin
      blh_top_log::error($sformatf("RERUN_LIMIT %h across a reset, written %h", word, value));
    end
    env.apb.read_check(blh_top_regs::ID, 32'h424C_0100, '1, "ID in background traffic");
    apb_traffic_ops++;
  end
  apb_traffic_running = 0;
endtask

task tap_traffic();
  tap_traffic_running = 1;
  while (background_on) begin
    bit [31:0] value = $urandom & 32'hFFFF;
    bit [31:0] rdata;
    bit error;
    bit core_in_reset;
    bit write_done;
    int unsigned generation = warm_generation;
    bit quiet = !warm_active;

    // Write, then read back. An update refused in a reset keeps its error
    // after the thaw, while core in reset clears two tck edges after it, so
    // an error without core in reset is wrong only while the reset lasts.
    env.tap.regacc(2'd2, REG_LOG_STALL_LIMIT, value, rdata, error, core_in_reset);
    write_done = !error;
    if (error || core_in_reset) begin
      tap_traffic_refused++;
      if (undisturbed(generation, quiet)) begin
        blh_top_log::error($sformatf(
                           "TAP write status error %b core-in-reset %b with no reset",
                           error,
                           core_in_reset
                           ));
      end else if (error && !core_in_reset && warm_active) begin
        blh_top_log::error("TAP write refused in a reset without core-in-reset");
      end
    end
    env.tap.regacc(2'd1, REG_LOG_STALL_LIMIT, 0, rdata, error, core_in_reset);
    if (!error && undisturbed(generation, quiet)) begin
      blh_top_log::check("LOG_STALL_LIMIT read back over TAP", rdata, value);
    end else if (!error && rdata != value && rdata != 32'h0100) begin
      blh_top_log::error($sformatf("LOG_STALL_LIMIT %h across a reset, written %h", rdata, value));
    end
    if (error && !core_in_reset && (undisturbed(generation, quiet) || warm_active)) begin
      blh_top_log::error("TAP read refused without core-in-reset");
    end
    tap_traffic_ops++;
  end
  tap_traffic_running = 0;
endtask

task start_traffic(bit with_tap);
  background_on = 1;
  fork
    apb_traffic();
  join_none
  if (with_tap) begin
    fork
      tap_traffic();
    join_none
  end
  env.wait_cycles(1);
endtask

task stop_traffic();
  background_on = 0;
  while (apb_traffic_running || tap_traffic_running) env.wait_cycles(1);
  blh_top_log::info($sformatf(
                    "background traffic: %0d APB rounds, %0d TAP rounds, %0d TAP writes refused",
                    apb_traffic_ops,
                    tap_traffic_ops,
                    tap_traffic_refused
                    ));
endtask

// ---------------------------------------------------------------------------
// Warm reset with the port checks of the frozen period
// ---------------------------------------------------------------------------

bit [PARTS-1:0] expect_recover;
bit [PARTS-1:0] expect_faulted;
bit [PARTS-1:0] expect_scan_state;
bit [PARTS-1:0] exit_watch_stop;
longint unsigned warm_fall;
longint unsigned warm_rise;
bit warm_rose;
bit freeze_watch_done;
bit [PARTS-1:0] frozen_out_of_service;
bit [PARTS-1:0] frozen_scan_en;
bit [PARTS-1:0][7:0] frozen_tp_en;
bit [PARTS-1:0] frozen_clamp;
bit [PARTS-1:0] frozen_reset_req;
bit [PARTS-1:0] frozen_quiesce_req;
int unsigned freeze_errors;

function void freeze_error(string message);
  freeze_errors++;
  if (freeze_errors <= 12) blh_top_log::error(message);
endfunction

// Check every partition and the run ports from the freeze until the unfreeze
task watch_freeze();
  longint unsigned now;
  int unsigned cg_off_cycle = 0;
  int unsigned apb_held_cycles = 0;
  bit apb_busy = apb_traffic_running;
  freeze_watch_done = 0;

  // Note when cg_en of the partitions placed out of service first reads 0
  while (env.cycle() < warm_fall + WARM_FREEZE_EDGE + 1) begin
    env.wait_cycles(1);
    if (cg_off_cycle == 0) begin
      bit all_off = 1;
      for (int unsigned p = 0; p < PARTS; p++) begin
        if ((expect_recover[p] || expect_faulted[p]) && env.part_vif.clamp[p] &&
            env.part_vif.cg_en[p] != '0)
          all_off = 0;
      end
      if (all_off) cg_off_cycle = int'(env.cycle() - warm_fall);
    end
  end
  if ((expect_recover | expect_faulted) != 0) begin
    blh_top_log::info($sformatf(
                      "cg_en of the out-of-service partitions reads 0 from cycle %0d after rst_n fell",
                      cg_off_cycle
                      ));
  end

  // Take the frozen values and check which partitions are out of service
  for (int unsigned p = 0; p < PARTS; p++) begin
    frozen_scan_en[p] = env.part_vif.scan_en[p];
    frozen_tp_en[p] = env.part_vif.tp_en[p];
    frozen_clamp[p] = env.part_vif.clamp[p];
    frozen_reset_req[p] = env.part_vif.reset_req[p];
    frozen_quiesce_req[p] = env.part_vif.quiesce_req[p];
    frozen_out_of_service[p] = env.part_vif.clamp[p] ||
        (env.part_vif.quiesce_req[p] && env.part_vif.quiesce_ack[p]);
    if (frozen_out_of_service[p] != (expect_recover[p] || expect_faulted[p])) begin
      freeze_error($sformatf(
                   "partition %0d: out of service %b at the freeze, the test placed it %s",
                   p,
                   frozen_out_of_service[p],
                   (expect_recover[p] || expect_faulted[p]) ? "out of service" : "in service"
                   ));
    end
  end
  blh_top_log::info($sformatf(
                    "freeze: out of service %b, scan_en %b, clamp %b, reset_req %b, quiesce_req %b",
                    frozen_out_of_service,
                    frozen_scan_en,
                    frozen_clamp,
                    frozen_reset_req,
                    frozen_quiesce_req
                    ));

  forever begin
    now = env.cycle();
    if (warm_rose && now >= warm_fall + warm_thaw_edge()) break;
    for (int unsigned p = 0; p < PARTS; p++) begin
      bit same = env.part_vif.scan_en[p] == frozen_scan_en[p] &&
          env.part_vif.tp_en[p] == frozen_tp_en[p] && env.part_vif.clamp[p] == frozen_clamp[p] &&
          env.part_vif.reset_req[p] == frozen_reset_req[p] &&
          env.part_vif.quiesce_req[p] == frozen_quiesce_req[p];
      if (frozen_out_of_service[p]) begin
        // Clocks stop only while clamped, because after the release reset
        // the partition holds mission state
        if (!same || env.part_vif.cg_en[p] != (frozen_clamp[p] ? '0 : '1)) begin
          freeze_error($sformatf(
                       "partition %0d frozen out of service, cycle %0d after rst_n fell: scan_en %b tp_en %h clamp %b reset_req %b quiesce_req %b cg_en %b",
                       p,
                       now - warm_fall,
                       env.part_vif.scan_en[p],
                       env.part_vif.tp_en[p],
                       env.part_vif.clamp[p],
                       env.part_vif.reset_req[p],
                       env.part_vif.quiesce_req[p],
                       env.part_vif.cg_en[p]
                       ));
        end
      end else if (!same || env.part_vif.cg_en[p] != '1 || env.part_vif.scan_en[p] ||
                   env.part_vif.clamp[p] || env.part_vif.reset_req[p] ||
                   env.part_vif.tp_en[p] != '0 || env.part_vif.scan_in[p] != '0) begin
        freeze_error($sformatf(
                     "partition %0d in service, cycle %0d after rst_n fell: scan_en %b tp_en %h clamp %b reset_req %b quiesce_req %b cg_en %b",
                     p,
                     now - warm_fall,
                     env.part_vif.scan_en[p],
                     env.part_vif.tp_en[p],
                     env.part_vif.clamp[p],
                     env.part_vif.reset_req[p],
                     env.part_vif.quiesce_req[p],
                     env.part_vif.cg_en[p]
                     ));
      end
    end

    // Nothing is offered while the internal warm reset is asserted, from
    // edge 5 + S until the central units leave it after edge H' + 2
    if (now >= warm_fall + WARM_RESET_EDGE && (!warm_rose || now < warm_fall + warm_lift_edge()))
    begin
      if (env.sm.vif.done != '0 || env.sm.vif.fault_valid || env.sm.vif.irq ||
          env.ate.vif.out_valid != '0 || env.ate.vif.in_ready != '0) begin
        freeze_error($sformatf(
                     "cycle %0d after rst_n fell: sm_done %b sm_fault_valid %b irq %b ate_out_valid %b ate_in_ready %b",
                     now - warm_fall,
                     env.sm.vif.done,
                     env.sm.vif.fault_valid,
                     env.sm.vif.irq,
                     env.ate.vif.out_valid,
                     env.ate.vif.in_ready
                     ));
      end
    end

    // No APB transfer completes from the internal reset until the thaw. One
    // taken before the freeze may complete in the frozen cycles before it.
    if (now >= warm_fall + WARM_RESET_EDGE && env.apb.vif.PSEL && env.apb.vif.PENABLE &&
        env.apb.vif.PREADY) begin
      freeze_error($sformatf("PREADY high %0d cycles after rst_n fell", now - warm_fall));
    end
    if (env.apb.vif.PSEL && env.apb.vif.PENABLE) apb_held_cycles++;
    env.wait_cycles(1);
  end
  blh_top_log::info($sformatf("APB access phase held for %0d frozen cycles", apb_held_cycles));
  if (apb_busy && apb_held_cycles == 0) begin
    blh_top_log::error("background APB traffic never met the frozen period");
  end
  freeze_watch_done = 1;
endtask

// Assert rst_n at this falling edge and start the checks; the random
// regression keeps the run ends and reports taken so far
task warm_assert(bit keep_events = 0);
  if (!keep_events) begin
    env.sm.dones.delete();
    env.sm.reports.delete();
  end
  for (int unsigned p = 0; p < PARTS; p++) begin
    if (expect_recover[p] || expect_faulted[p]) begin
      env.scoreboard.note_abort(p);
      env.part_vif.cfg_stop[p] = 1'b1;
    end
  end
  warm_rose = 0;
  warm_generation++;
  warm_active = 1;
  warm_fall = env.cycle();
  env.part_vif.rst_n = 1'b0;
  blh_top_log::info($sformatf(
                    "rst_n asserted: recover %b, faulted %b", expect_recover, expect_faulted));
  fork
    watch_freeze();
  join_none
  for (int unsigned p = 0; p < PARTS; p++) begin
    if (expect_recover[p]) begin
      automatic int unsigned part = p;
      exit_watch_stop[part] = 1'b0;
      fork
        watch_recovery_exit(part);
      join_none
    end
  end
endtask

task warm_release();
  env.part_vif.rst_n = 1'b1;
  warm_rise = env.cycle();
  warm_rose = 1;
  blh_top_log::info($sformatf("rst_n released after %0d cycles", warm_rise - warm_fall));
  fork
    begin
      env.wait_cycles(warm_thaw_cycles() + 3);
      warm_active = 0;
    end
  join_none
endtask

// APB read set up in the first cycle after a reset ends; call at that falling edge
task apb_first_read(bit [15:0] addr, bit [31:0] expected, string what, int unsigned min_waits,
                    int unsigned max_waits);
  bit [31:0] rdata;
  bit error;
  env.apb.transfer(0, addr, 0, 0, rdata, error, 0, 1);
  blh_top_log::info($sformatf(
                    "APB read in the first cycle after %s: %0d wait states, data %h",
                    what,
                    env.apb.last_waits,
                    rdata
                    ));
  blh_top_log::check({"APB first read after ", what}, rdata, expected);
  blh_top_log::check({"APB first read PSLVERR after ", what}, error, 0);
  if (env.apb.last_waits < min_waits || env.apb.last_waits > max_waits) begin
    blh_top_log::error($sformatf(
                       "APB first read after %s: %0d wait states, expected %0d to %0d",
                       what,
                       env.apb.last_waits,
                       min_waits,
                       max_waits
                       ));
  end
endtask

// Capture the status of an update sent while the internal warm reset is asserted
task pin_status_in_reset();
  bit [63:0] status;
  int unsigned polls = 0;
  do begin
    repeat (4) pin_tms(0);
    pin_dr_scan(50, 0, status);
    polls++;
  end while (!status[0] && polls < 3);
  blh_top_log::info($sformatf("TAP status of an update in warm reset: %h after %0d captures",
                              status[3:0], polls));
  blh_top_log::check("TAP update in warm reset: done", status[0], 1);
  blh_top_log::check("TAP update in warm reset: error", status[1], 1);
  blh_top_log::check("TAP update in warm reset: core in reset", status[2], 1);
  blh_top_log::check("TAP update in warm reset: busy", status[3], 0);
endtask

// Abort bound that restarts at the thaw
localparam int unsigned RECOVERY_RESET_BOUND = 64;

// Edges after which the last warm reset lifts at the central units and
// thaws. A pulse shorter than 3 + S cycles runs the sequence of one of that
// width, so both come later after the rise.
function automatic int warm_lift_edge();
  return warm_edge_high(int'(warm_rise - warm_fall)) + 2;
endfunction

function automatic int warm_thaw_edge();
  return warm_edge_high(int'(warm_rise - warm_fall)) + WARM_THAW_AFTER_HIGH;
endfunction

// Cycles from rst_n rising to the first unfrozen cycle of the last warm reset
function automatic int unsigned warm_thaw_cycles();
  return int'(longint'(warm_fall) + warm_thaw_edge() - longint'(warm_rise));
endfunction

// Check the exit order at the ports from the warm reset until the recovery ends
task watch_recovery_exit(int unsigned p);
  longint unsigned last_scan = env.part_vif.scan_en[p] ? env.cycle() : 0;
  bit reset_q = env.part_vif.reset_req[p];
  bit reset_seen = reset_q;
  bit done_since_rise = 0;
  while (!exit_watch_stop[p]) begin
    env.wait_cycles(1);
    if (env.part_vif.scan_en[p]) last_scan = env.cycle();
    if (warm_rose && env.part_vif.reset_done[p]) done_since_rise = 1;

    // Recovery raises the reset within the restarted bound after the thaw
    if (warm_rose && !reset_seen && !done_since_rise &&
        env.cycle() > warm_rise + warm_thaw_cycles() + RECOVERY_RESET_BOUND) begin
      blh_top_log::error($sformatf(
                         "partition %0d: no reset_req %0d cycles after rst_n rose in recovery",
                         p,
                         env.cycle() - warm_rise
                         ));
      reset_seen = 1;
    end
    if (env.part_vif.reset_req[p] && !reset_q) begin
      if (warm_rose && !done_since_rise) begin
        blh_top_log::info($sformatf("partition %0d: recovery raised reset_req %0d cycles after rst_n rose",
                                    p, env.cycle() - warm_rise));
      end
      if (env.part_vif.scan_en[p] || env.cycle() - last_scan < 5 || env.part_vif.tp_en[p] != '0)
      begin
        blh_top_log::error($sformatf(
                           "partition %0d: reset_req rose %0d cycles after scan_en in recovery",
                           p,
                           env.cycle() - last_scan
                           ));
      end
      reset_seen = 1;
    end

    // No domain clock runs on scan state before the reset request
    if (expect_scan_state[p] && !reset_seen && env.cycle() > warm_fall + WARM_FREEZE_EDGE &&
        env.part_vif.cg_en[p] != '0) begin
      blh_top_log::error($sformatf(
                         "partition %0d: cg_en %b before recovery raised reset_req",
                         p,
                         env.part_vif.cg_en[p]
                         ));
      reset_seen = 1;
    end
    reset_q = env.part_vif.reset_req[p];
  end
endtask

// Follow a recovery to RECOVERED and its fault report
task check_recovery(int unsigned p, int unsigned limit = 100000);
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  env.wait_done(p, limit, done, seen);
  if (seen) begin
    blh_top_log::check($sformatf("partition %0d result after the warm reset", p), done.result,
                       RESET_RECOVERED);
    env.wait_released(p, 20000);
  end
  exit_watch_stop[p] = 1'b1;
  env.wait_report(p, 4000, report, seen);
  if (!seen) begin
    blh_top_log::error($sformatf("partition %0d: no fault report for the recovery", p));
  end else begin
    blh_top_log::check($sformatf("partition %0d recovery fault code", p), report.code,
                       RESET_RECOVERED);
    blh_top_log::check($sformatf("partition %0d recovery fault interval", p), report.interval, 0);
  end
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  blh_top_log::info($sformatf("partition %0d recovered", p));
endtask

// Check that nothing reported a run end of a partition
function void check_no_done(int unsigned p, string what);
  blh_top_done_t done;
  if (env.sm.take_done(p, done)) begin
    blh_top_log::error($sformatf("partition %0d: sm_done result %0d %s", p, done.result, what));
  end
endfunction

// Check the registers that a reset returns to their reset values
task check_reset_values(string what, bit [PARTS-1:0] recovered, bit [PARTS-1:0] out_of_service,
                        bit [PARTS-1:0] faulted, bit traffic_written);
  bit [31:0] capture_reset = 0;
  bit [31:0] stagger_reset = 0;
  bit [31:0] word;
  string label = {" after ", what};
  for (int unsigned d = 0; d < DOMAINS; d++) begin
    capture_reset[3*d+:3] = 3'd1;
    stagger_reset[4*d+:4] = 4'(d);
  end
  blh_top_log::info({"reset values", label});

  // Global registers
  env.apb.read_check(blh_top_regs::LOCK, 0, 32'h1, {"LOCK", label});
  env.apb.read_check(blh_top_regs::BUDGET, 32'hFFFF, '1, {"BUDGET", label});
  env.apb.read_check(blh_top_regs::HOLD_LIMIT, 32'hFFFF_FFFF, '1, {"HOLD_LIMIT", label});
  env.apb.read_check(blh_top_regs::TIMER_PERIOD, 0, '1, {"TIMER_PERIOD", label});
  env.apb.read_check(blh_top_regs::KEYON_MASK, 0, '1, {"KEYON_MASK", label});
  env.apb.read_check(blh_top_regs::PERIODIC_MASK, 0, '1, {"PERIODIC_MASK", label});
  env.apb.read_check(blh_top_regs::UPDATE_MASK, 0, '1, {"UPDATE_MASK", label});
  env.apb.read_check(blh_top_regs::QUIESCE_TIMEOUT, 32'hFFFF, '1, {"QUIESCE_TIMEOUT", label});
  env.apb.read_check(blh_top_regs::RESET_TIMEOUT, 32'hFFFF, '1, {"RESET_TIMEOUT", label});
  if (!traffic_written) begin
    env.apb.read_check(blh_top_regs::LOG_STALL_LIMIT, 32'h0100, '1, {"LOG_STALL_LIMIT", label});
    env.apb.read_check(REG_RERUN_LIMIT, 32'hFF_FFFF, '1, {"RERUN_LIMIT", label});
  end
  env.apb.read_check(blh_top_regs::IRQ_ENABLE, 0, '1, {"IRQ_ENABLE", label});
  env.apb.read_check(blh_top_regs::IRQ_STATUS, (recovered != 0) ? 32'h1 : 32'h0,
                     (recovered != 0) ? 32'h1D : 32'h1F, {"IRQ_STATUS", label});
  env.apb.read_check(blh_top_regs::PENDING, 0, '1, {"PENDING", label});
  env.apb.read_check(blh_top_regs::RUNNING, 0, '1, {"RUNNING", label});
  env.apb.read_check(blh_top_regs::HELD, 0, '1, {"HELD", label});
  env.apb.read_check(blh_top_regs::COUNTED, 32'hFFFF_0000, '1, {"COUNTED", label});
  env.apb.read_check(blh_top_regs::OUT_OF_SERVICE, 32'(out_of_service), '1,
                     {"OUT_OF_SERVICE", label});
  env.apb.read_check(blh_top_regs::FAULTED, 32'(faulted), '1, {"FAULTED", label});
  env.apb.read_check(blh_top_regs::FAILLOG_STATUS, 0, '1, {"FAILLOG_STATUS", label});
  env.apb.read_check(blh_top_regs::FAILLOG_INFO, 0, 32'h8000_0000, {"FAILLOG_INFO", label});
  for (int unsigned g = 0; g < GROUPS; g++) begin
    env.apb.read_check(blh_top_regs::ate_owner(g), 0, '1, {"ATE_OWNER", label});
  end

  // Partition registers, a few partitions in the large build
  for (int unsigned p = 0; p < PARTS; p++) begin
    string part;
    if (!FULL_SIZE && p > 3 && p != PARTS - 1) continue;
    part = $sformatf(" of partition %0d%s", p, label);
    env.apb.read_check(blh_top_regs::part_cost(p), 0, '1, {"PART_COST", part});
    env.apb.read_check(blh_top_regs::window(p, 'h00), 0, '1, {"RUN_CTRL", part});
    env.apb.read_check(blh_top_regs::window(p, 'h04), 32'h11, '1, {"TIMING", part});
    env.apb.read_check(blh_top_regs::window(p, 'h08), capture_reset, '1, {"CAPTURE", part});
    env.apb.read_check(blh_top_regs::window(p, 'h0C), stagger_reset, '1, {"STAGGER", part});
    env.apb.read_check(blh_top_regs::window(p, 'h10), 0, '1, {"RATIO", part});
    env.apb.read_check(blh_top_regs::window(p, 'h14), 0, '1, {"ATE", part});
    env.apb.read_check(blh_top_regs::window(p, 'h18), 0, '1, {"EXPECTED_CRC", part});
    env.apb.read_check(blh_top_regs::window(p, 'h20), recovered[p] ? RESET_RECOVERED : 32'h0F,
                       '1, {"RESULT", part});
    for (int unsigned w = 0; w < CHAINS / 32; w++) begin
      env.apb.read_check(blh_top_regs::window(p, 'h40 + 4 * w), 0, '1, {"CHAIN_MASK", part});
    end
    for (int unsigned w = 0; w < CHAINS / 64; w++) begin
      env.apb.read_check(blh_top_regs::window(p, 'h60 + 4 * w), 0, '1, {"WEIGHT", part});
    end
  end
endtask

// ---------------------------------------------------------------------------
// Warm reset across partitions in different phases
// ---------------------------------------------------------------------------

task reset_warm();
  int unsigned a = 1;
  int unsigned b = 2;
  int unsigned c = 3;
  blh_top_run run_a;
  blh_top_run run_b;
  blh_top_run run_c;
  bit reached;
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;

  env.apb.strict_waits = 0;
  env.tap.reset();

  // Round 1: capture window, mid-shift and quiesce, with both ports busy
  blh_top_log::info("round 1: capture window, mid-shift, quiesce wait, ports busy");
  program_globals(200);
  raise_irq(c);
  set_handshakes(b, 2, 2, 8000, 2);
  set_handshakes(c, 30000, 2);
  run_b = phase_run(b, 2, 24, 6);
  run_c = phase_run(c, 1, 2, 4);
  run_a = phase_run(a, 2, 12, 5);
  launch(run_b);
  launch(run_c);
  launch(run_a);
  start_traffic(1);
  wait_phases('{a, b, c}, '{PHASE_CAPTURE, PHASE_SHIFT, PHASE_QUIESCE}, 100000, reached);
  expect_recover = '0;
  expect_faulted = '0;
  expect_recover[a] = 1'b1;
  expect_recover[b] = 1'b1;
  expect_scan_state = expect_recover;
  warm_assert();
  env.wait_cycles(40);
  background_on = 0;
  env.wait_cycles(20);
  warm_release();
  stop_traffic();
  wait (freeze_watch_done);

  // a recovers, b waits in recovery for its slow reset, c was never out of service
  check_recovery(a);
  env.wait_released(c, 2000);
  env.disarm(c);
  env.part_vif.cfg_stop[c] = 1'b0;
  set_handshakes(c);
  check_no_done(c, "after a warm reset in its quiesce wait");
  check_reset_values("the first warm reset", expect_recover & ~(32'h1 << b), 32'h1 << b, '0, 1);
  if (!env.part_vif.reset_req[b] || !env.part_vif.clamp[b]) begin
    blh_top_log::error($sformatf(
                       "partition %0d not waiting in recovery: reset_req %b clamp %b",
                       b,
                       env.part_vif.reset_req[b],
                       env.part_vif.clamp[b]
                       ));
  end

  // Round 2: recovery, diagnosis rerun and the reset_done fall, TAP update in reset
  blh_top_log::info("round 2: recovery, diagnosis rerun, reset_done fall, first-cycle accesses");
  program_globals(200);
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  set_handshakes(c, 2, 2, 2, 3000);
  pins_take();
  pin_regacc_request(2'd2, blh_top_regs::HOLD_LIMIT, 32'h1234_5678);
  run_c = phase_run(c, 1, 2, 4);
  launch(run_c);
  wait_phases('{c}, '{PHASE_RESET_FALL}, 20000, reached);
  run_a = phase_run(a, 2, 10, 5);
  run_a.cfg.diag_en = 1'b1;
  run_a.defect_enable = 1;
  run_a.defect_chain = 2;
  run_a.defect_position = 1;
  run_a.defect_window = 3;
  launch(run_a, 0);
  wait_phases('{a, b, c}, '{PHASE_RERUN, PHASE_RESET_WAIT, PHASE_RESET_FALL}, 100000, reached);
  expect_recover = '0;
  expect_recover[a] = 1'b1;
  expect_recover[b] = 1'b1;
  expect_recover[c] = 1'b1;
  expect_scan_state = '0;
  expect_scan_state[a] = 1'b1;
  set_handshakes(b);
  warm_assert();

  // TAP update while the internal reset is asserted: core in reset, no effect
  env.wait_cycles(WARM_RESET_EDGE + 3);
  pin_update();
  pin_status_in_reset();
  pin_regacc_request(2'd2, blh_top_regs::HOLD_LIMIT, 32'h0BAD_F00D);
  env.wait_cycles(10);

  // APB and TAP accesses in the first cycle after the reset ends
  warm_release();
  fork
    apb_first_read(blh_top_regs::ID, 32'h424C_0100, "rst_n", 5, WARM_THAW_AFTER_HIGH + 4);
    begin
      pin_update();
      pin_regacc_status(rdata, error, core_in_reset);
      blh_top_log::info($sformatf(
                        "TAP update on the first tck after rst_n: error %b core in reset %b",
                        error,
                        core_in_reset
                        ));
      if (core_in_reset) blh_top_log::error("TAP status reports core in reset after the thaw");
    end
  join
  wait (freeze_watch_done);
  env.apb.read_check(blh_top_regs::HOLD_LIMIT, error ? 32'hFFFF_FFFF : 32'h0BAD_F00D, '1,
                     "HOLD_LIMIT after a TAP write in warm reset and one on the first tck after it");
  env.apb.write(blh_top_regs::HOLD_LIMIT, 32'hFFFF_FFFF);
  pin_regacc(2'd1, blh_top_regs::HOLD_LIMIT, 0, rdata, error, core_in_reset);
  blh_top_log::check("TAP read after the warm reset error", error, 0);
  pins_release();
  set_handshakes(c);
  fork
    check_recovery(a);
    check_recovery(b);
    check_recovery(c);
  join
  check_reset_values("the second warm reset", expect_recover, '0, '0, 0);
  env.apb.strict_waits = 1;
endtask

// A faulted partition stays faulted across a warm reset and is not admitted (DR-06)
task reset_warm_faulted();
  int unsigned a = 1;
  int unsigned c = 3;
  blh_top_run run_a;
  blh_top_run run_c;
  bit reached;
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;

  env.apb.strict_waits = 0;
  program_globals(200);
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 400);
  set_handshakes(c, 2, 2, 2, 2, 1);
  run_c = phase_run(c, 1, 2, 4);
  launch(run_c);
  env.wait_done(c, 20000, done, seen);
  if (seen) blh_top_log::check("result of a reset_done that never rises", done.result, 7);
  env.wait_report(c, 4000, report, seen);
  if (seen) blh_top_log::check("fault code of the reset timeout", report.code, 7);
  env.disarm(c);
  env.apb.read_check(blh_top_regs::FAULTED, 32'h1 << c, '1, "FAULTED after the reset timeout");
  run_a = phase_run(a, 2, 16, 6);
  launch(run_a);
  wait_phases('{a}, '{PHASE_SHIFT}, 100000, reached);
  expect_recover = '0;
  expect_faulted = '0;
  expect_recover[a] = 1'b1;
  expect_faulted[c] = 1'b1;
  expect_scan_state = expect_recover;
  warm_assert();
  env.wait_cycles(30);
  warm_release();
  apb_first_read(blh_top_regs::FAULTED, 32'h1 << c, "rst_n with a faulted partition", 5,
                 WARM_THAW_AFTER_HIGH + 4);
  wait (freeze_watch_done);
  check_recovery(a);

  // The faulted partition holds its outputs and takes no run
  env.sm.request(c);
  for (int unsigned i = 0; i < 600; i++) begin
    env.wait_cycles(1);
    if (!env.part_vif.clamp[c] || !env.part_vif.quiesce_req[c] || !env.part_vif.reset_req[c]) begin
      blh_top_log::error($sformatf(
                         "faulted partition %0d released its outputs: clamp %b quiesce_req %b reset_req %b",
                         c,
                         env.part_vif.clamp[c],
                         env.part_vif.quiesce_req[c],
                         env.part_vif.reset_req[c]
                         ));
      break;
    end
  end
  check_no_done(c, "while faulted after the warm reset");
  env.apb.read_check(blh_top_regs::FAULTED, 32'h1 << c, '1, "FAULTED after the warm reset");
  env.apb.read_check(blh_top_regs::window(c, blh_top_regs::STATUS), 32'h49, 32'h6F,
                     "STATUS of the faulted partition with a request pending");
  env.apb.read_check(blh_top_regs::RUNNING, 0, '1, "RUNNING with a faulted partition requested");

  // Cancel the request, then recover the partition
  env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << c);
  env.wait_done(c, 2000, done, seen);
  if (seen) blh_top_log::check("result of the cancelled request", done.result, MODEL_ABORTED);
  env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << c);
  set_handshakes(c);
  env.wait_done(c, 20000, done, seen);
  if (seen) blh_top_log::check("result of CMD_RECOVER", done.result, RESET_RECOVERED);
  env.wait_released(c, 20000);
  env.wait_report(c, 4000, report, seen);
  if (!seen) blh_top_log::error("no fault report for CMD_RECOVER");
  else blh_top_log::check("fault code of CMD_RECOVER", report.code, RESET_RECOVERED);
  env.apb.read_check(blh_top_regs::FAULTED, 0, '1, "FAULTED after CMD_RECOVER");

  // The partition is admitted again
  run_c = phase_run(c, 1, 3, 4);
  launch(run_c);
  finish_run(run_c);
  env.apb.strict_waits = 1;
endtask

// rst_n low for a single cycle in mid-shift
task reset_warm_short();
  int unsigned a = GENERIC_PART;
  blh_top_run run_a;
  bit reached;
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;

  env.apb.strict_waits = 0;
  env.tap.reset();
  program_globals(200);
  raise_irq(PARTS - 1);
  pins_take();
  pin_regacc_request(2'd2, blh_top_regs::HOLD_LIMIT, 32'h0000_5151);
  run_a = phase_run(a, 2, 12, 6);
  launch(run_a);
  wait_phases('{a}, '{PHASE_SHIFT}, 100000, reached);
  expect_recover = '0;
  expect_faulted = '0;
  expect_recover[a] = 1'b1;
  expect_scan_state = expect_recover;
  warm_assert();
  env.wait_cycles(1);
  warm_release();
  // The read's first access cycle ends at edge 3, before the guard freezes
  // after edge 3 + S, so it returns the budget from before the reset with
  // its normal waits
  fork
    apb_first_read(blh_top_regs::BUDGET, 32'd200, "a one-cycle rst_n", 2, 2);
    begin
      pin_update();
      pin_regacc_status(rdata, error, core_in_reset);
      blh_top_log::info($sformatf(
                        "TAP update on the first tck after the one-cycle rst_n: error %b core in reset %b",
                        error,
                        core_in_reset
                        ));
      // Allow error alone, which a refused update keeps after the thaw
      if (core_in_reset && !error) blh_top_log::error("TAP core in reset without a refused update");
    end
  join
  wait (freeze_watch_done);
  env.apb.read_check(blh_top_regs::BUDGET, 32'hFFFF, '1, "BUDGET after the one-cycle reset");
  env.apb.read_check(blh_top_regs::HOLD_LIMIT, error ? 32'hFFFF_FFFF : 32'h0000_5151, '1,
                     "HOLD_LIMIT after the TAP write at the one-cycle reset");
  env.apb.write(blh_top_regs::HOLD_LIMIT, 32'hFFFF_FFFF);
  pins_release();
  check_recovery(a);
  check_reset_values("a one-cycle warm reset", expect_recover, '0, '0, 0);

  // The partition runs again
  program_globals(200);
  run_a = phase_run(a, 1, 3, 5);
  launch(run_a);
  finish_run(run_a);
  env.apb.strict_waits = 1;
endtask

// rst_n while a snapshot holds off an access to the partition's window
task reset_warm_snapshot();
  int unsigned a = GENERIC_PART;
  blh_top_run run_a;
  int unsigned hits = 0;

  env.apb.strict_waits = 0;
  for (int unsigned iteration = 0; iteration < 4; iteration++) begin
    bit triggered = 0;
    bit reader_done = 0;
    bit [31:0] run_ctrl;
    bit [31:0] seen_word;
    int unsigned held = 0;

    program_globals(200);
    set_handshakes(a, 400, 2);
    run_a = phase_run(a, 16, 1, 4);
    run_a.compute();
    env.program_config(run_a);
    env.program_table(run_a);
    run_ctrl = run_a.cfg.reg_word('h00);
    env.sm.request(a);

    // Read the window back to back until one read is held by the snapshot
    fork
      begin
        int unsigned reads = 0;
        while (!triggered && reads < 200) begin
          bit [31:0] word;
          bit error;
          env.apb.transfer(0, blh_top_regs::window(a, 0), 0, 0, word, error, 0);
          seen_word = word;
          reads++;
        end
        reader_done = 1;
      end
    join_none
    while (!triggered && !reader_done) begin
      env.wait_cycles(1);
      if (env.apb.vif.PSEL && env.apb.vif.PENABLE && !env.apb.vif.PREADY) held++;
      else held = 0;
      if (held == 3 + iteration) begin
        triggered = 1;
        expect_recover = '0;
        expect_faulted = '0;
        expect_scan_state = '0;
        warm_assert();
      end
    end
    if (!triggered) begin
      blh_top_log::error("no window read was held by the snapshot");
      continue;
    end
    hits++;
    env.wait_cycles(8);
    warm_release();
    wait (freeze_watch_done);

    // The held read must end after the unfreeze
    for (int unsigned i = 0; i < 2000 && !reader_done; i++) env.wait_cycles(1);
    if (!reader_done) begin
      blh_top_log::error($sformatf(
                         "APB read of %h held by the snapshot has no PREADY 2000 cycles after rst_n rose",
                         blh_top_regs::window(a, 0)
                         ));
      return;
    end
    if (frozen_quiesce_req[a]) begin
      blh_top_log::error("quiesce_req was up when rst_n fell during the snapshot");
    end
    if (seen_word != run_ctrl && seen_word != 0) begin
      blh_top_log::error($sformatf(
                         "window read held across the reset returned %h, programmed %h",
                         seen_word,
                         run_ctrl
                         ));
    end

    // The partition was never touched and no run end is reported
    env.wait_cycles(600);
    check_no_done(a, "after a warm reset in its snapshot");
    if (env.part_vif.quiesce_req[a] || env.part_vif.clamp[a]) begin
      blh_top_log::error("partition left mission mode after a warm reset in its snapshot");
    end
    env.apb.read_check(blh_top_regs::PENDING, 0, '1, "PENDING after a warm reset in a snapshot");
    env.apb.read_check(blh_top_regs::RUNNING, 0, '1, "RUNNING after a warm reset in a snapshot");
    env.apb.read_check(blh_top_regs::window(a, blh_top_regs::RESULT), 32'h0F, '1,
                       "RESULT after a warm reset in a snapshot");
    blh_top_log::info($sformatf(
                      "warm reset %0d cycles into a held window read during the snapshot",
                      3 + iteration
                      ));
  end
  blh_top_log::check("warm resets that hit a snapshot", hits, 4);

  // A full run after the interrupted snapshots
  set_handshakes(a);
  program_globals(200);
  run_a = phase_run(a, 3, 3, 5);
  launch(run_a);
  finish_run(run_a);
  env.apb.strict_waits = 1;
endtask

// ---------------------------------------------------------------------------
// Power-on reset alone
// ---------------------------------------------------------------------------

task reset_por();
  int unsigned a = 1;
  int unsigned b = 2;
  int unsigned c = 3;
  int unsigned low_cycles = 40;
  blh_top_run run_a;
  blh_top_run run_b;
  blh_top_run run_c;
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  bit reached;
  bit [3:0] captured;
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;
  int unsigned por_errors = 0;

  env.apb.strict_waits = 0;
  env.tap.reset();
  program_globals(200);

  // A faulted partition, then runs in capture and mid-shift
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 300);
  set_handshakes(c, 2, 2, 2, 2, 1);
  run_c = phase_run(c, 1, 2, 4);
  launch(run_c);
  env.wait_done(c, 20000, done, seen);
  if (seen) blh_top_log::check("result of a reset_done that never rises", done.result, 7);
  env.wait_report(c, 4000, report, seen);
  env.disarm(c);
  env.apb.read_check(blh_top_regs::FAULTED, 32'h1 << c, '1, "FAULTED before por_n");
  raise_irq(0);
  run_b = phase_run(b, 2, 20, 6);
  run_a = phase_run(a, 2, 12, 5);
  launch(run_b);
  launch(run_a);
  env.apb.write(blh_top_regs::LOCK, 32'h4C4F_434B);

  // Park the TAP in Shift-DR of BYPASS
  pins_take();
  pin_ir_scan(blh_tap_agent::IR_BYPASS, captured);
  pin_tms(1);
  pin_tms(0);
  pin_tms(0);
  repeat (3) pin_tms(0);
  wait_phases('{a, b}, '{PHASE_CAPTURE, PHASE_SHIFT}, 100000, reached);

  // Keep the partition counters, which por_n clears
  env.check_counters();
  env.sm.dones.delete();
  env.sm.reports.delete();
  env.scoreboard.note_abort(a);
  env.scoreboard.note_abort(b);
  env.part_vif.cfg_stop[a] = 1'b1;
  env.part_vif.cfg_stop[b] = 1'b1;
  env.part_vif.por_n = 1'b0;
  blh_top_log::info("por_n asserted");

  // Hold an APB access through por_n and check every output while it is low
  for (int unsigned i = 1; i <= low_cycles; i++) begin
    env.wait_cycles(1);
    if (i == 2) begin
      env.apb.vif.PSEL = 1'b1;
      env.apb.vif.PENABLE = 1'b0;
      env.apb.vif.PWRITE = 1'b0;
      env.apb.vif.PADDR = blh_top_regs::ID;
    end else if (i == 3) begin
      env.apb.vif.PENABLE = 1'b1;
    end else if (i == low_cycles) begin
      env.apb.vif.PSEL = 1'b0;
      env.apb.vif.PENABLE = 1'b0;
    end
    if (i >= 2) begin
      bit wrong = (env.apb.vif.PSEL && env.apb.vif.PENABLE && env.apb.vif.PREADY) ||
          env.sm.vif.done != '0 || env.sm.vif.fault_valid || env.sm.vif.irq ||
          env.ate.vif.out_valid != '0 || env.ate.vif.in_ready != '0 || env.tap.vif.tdo_en;
      for (int unsigned p = 0; p < PARTS; p++) begin
        wrong |= env.part_vif.scan_en[p] || env.part_vif.tp_en[p] != '0 ||
            env.part_vif.cg_en[p] != '1 || env.part_vif.clamp[p] || env.part_vif.reset_req[p] ||
            env.part_vif.quiesce_req[p] || env.part_vif.scan_in[p] != '0;
      end
      if (wrong) begin
        por_errors++;
        if (por_errors <= 4) begin
          blh_top_log::error($sformatf(
                             "cycle %0d of por_n: PREADY %b sm_done %b fault_valid %b irq %b ate %b/%b tdo_en %b scan_en %b clamp %b reset_req %b quiesce_req %b",
                             i,
                             env.apb.vif.PREADY,
                             env.sm.vif.done,
                             env.sm.vif.fault_valid,
                             env.sm.vif.irq,
                             env.ate.vif.out_valid,
                             env.ate.vif.in_ready,
                             env.tap.vif.tdo_en,
                             env.part_vif.scan_en,
                             env.part_vif.clamp,
                             env.part_vif.reset_req,
                             env.part_vif.quiesce_req
                             ));
        end
      end
    end
  end

  // APB and TAP accesses in the first cycle after por_n ends
  env.part_vif.por_n = 1'b1;
  pin_state = TAP_TLR;
  pin_ir = blh_tap_agent::IR_IDCODE;
  fork
    apb_first_read(blh_top_regs::ID, 32'h424C_0100, "por_n", 2, 30);
    begin
      pin_check_idcode("in the first tck cycles after por_n");

      // Pulse trst_n so a TAP that por_n missed does not hide the register checks
      pin_trst(0);
      #20ns;
      pin_trst(1);
      pin_regacc(2'd1, blh_top_regs::LOCK, 0, rdata, error, core_in_reset);
      blh_top_log::check("TAP read of LOCK after por_n: error", error, 0);
      blh_top_log::check("TAP read of LOCK after por_n", rdata, 0);
    end
  join
  pins_release();

  // Nothing recovers, nothing reports, and every register is at its reset value
  env.disarm(a);
  env.disarm(b);
  env.part_vif.cfg_stop[a] = 1'b0;
  env.part_vif.cfg_stop[b] = 1'b0;
  set_handshakes(c);
  env.wait_cycles(800);
  for (int unsigned p = 0; p < PARTS; p++) check_no_done(p, "after por_n");
  if (env.sm.reports.size() != 0) begin
    blh_top_log::error($sformatf("%0d fault reports after por_n", env.sm.reports.size()));
  end
  check_reset_values("por_n", '0, '0, '0, 0);
  for (int unsigned p = 0; p < PARTS; p++) begin
    if (!env.part_vif.in_service[p]) begin
      blh_top_log::error($sformatf("partition %0d out of service after por_n", p));
    end
  end

  // The block runs again
  program_globals(200);
  run_b = phase_run(b, 2, 3, 5);
  launch(run_b);
  finish_run(run_b);
  env.apb.strict_waits = 1;
endtask

// ---------------------------------------------------------------------------
// TAP reset alone
// ---------------------------------------------------------------------------

task reset_trst();
  int unsigned a = 1;
  int unsigned b = 2;
  int unsigned c = 3;
  blh_top_run run_a;
  blh_top_run run_b;
  blh_top_run run_c;
  bit reached;
  bit [31:0] rdata;
  bit [31:0] word;
  bit error;
  bit core_in_reset;

  env.apb.strict_waits = 1;
  env.tap.reset();
  program_globals(200);
  env.apb.write(REG_LOG_STALL_LIMIT, 32'h0300);
  set_handshakes(c, 600, 2);
  pins_take();
  pin_regacc_request(2'd2, REG_LOG_STALL_LIMIT, 32'h0777);
  run_b = phase_run(b, 2, 16, 6);
  run_c = phase_run(c, 1, 3, 4);
  run_a = phase_run(a, 2, 10, 5);
  launch(run_b);
  launch(run_c);
  launch(run_a);
  env.apb.strict_waits = 0;
  start_traffic(0);
  wait_phases('{a, b, c}, '{PHASE_CAPTURE, PHASE_SHIFT, PHASE_QUIESCE}, 100000, reached);

  // Update, then trst_n while the access crosses
  pin_tms(1);
  env.wait_cycles(2);
  pin_trst(0);
  blh_top_log::info("trst_n asserted in mid-access");
  for (int unsigned i = 0; i < 30; i++) begin
    env.wait_cycles(1);
    if (env.tap.vif.tdo_en) blh_top_log::error("tdo_en high while trst_n is asserted");
    if (i == 10) begin
      background_on = 0;
      while (apb_traffic_running) env.wait_cycles(1);
    end
  end

  // APB and TAP accesses in the first cycle after trst_n ends
  env.apb.strict_waits = 1;
  pin_trst(1);
  fork
    apb_first_read(blh_top_regs::ID, 32'h424C_0100, "trst_n", 2, 2);
    begin
      pin_check_idcode("in the first tck cycles after trst_n");
      pin_regacc(2'd1, REG_LOG_STALL_LIMIT, 0, rdata, error, core_in_reset);
      blh_top_log::check("TAP read after trst_n: error", error, 0);
      if (rdata != 32'h0300 && rdata != 32'h0777) begin
        blh_top_log::error($sformatf("LOG_STALL_LIMIT %h after trst_n in mid-write", rdata));
      end
    end
  join
  env.apb.read(REG_LOG_STALL_LIMIT, word);
  blh_top_log::check("LOG_STALL_LIMIT over APB and TAP after trst_n", word, rdata);
  pin_regacc(2'd2, REG_LOG_STALL_LIMIT, 32'h0100, rdata, error, core_in_reset);
  blh_top_log::check("TAP write after trst_n: error", error, 0);
  pins_release();
  stop_traffic();

  // Every run ends as the model says, untouched by trst_n
  env.apb.strict_waits = 0;
  set_handshakes(c);
  fork
    finish_run(run_a);
    finish_run(run_b);
    finish_run(run_c);
  join
  env.apb.strict_waits = 1;
endtask
