// Top-level tests for coverage closure

task dispatch_cov(output bit handled);
  handled = 1;
  case (name)
    "apb_tap_same_cycle": apb_tap_same_cycle();
    "tap_pause": tap_pause();
    "cov_configs": cov_configs();
    "abort_sweep": abort_sweep();
    "quiesce_timeouts": quiesce_timeouts();
    "budget_held": budget_held();
    "fault_intervals": fault_intervals();
    default: handled = 0;
  endcase
endtask

// ---------------------------------------------------------------------------
// APB and TAP writing in one clk cycle
// ---------------------------------------------------------------------------

localparam int unsigned SAME_CYCLE_LIMIT = 400;
localparam int unsigned APB_WRITE_CYCLES = 2;

// Cycle in which the next APB write completes, sampled at the falling edge
task port_apb_write_cycle(output longint unsigned at);
  int unsigned cycles = 0;
  do begin
    @(negedge env.part_vif.clk);
    #1ps;
    cycles++;
  end while (!(env.apb.vif.PSEL && env.apb.vif.PENABLE && env.apb.vif.PWRITE &&
               env.apb.vif.PREADY) && cycles < SAME_CYCLE_LIMIT);
  at = env.cycle();
  if (cycles >= SAME_CYCLE_LIMIT) blh_top_log::error("no APB write completed");
endtask

// Cycle in which irq is first seen high, sampled at the falling edge
task port_irq_cycle(output longint unsigned at);
  int unsigned cycles = 0;
  do begin
    @(negedge env.part_vif.clk);
    #1ps;
    cycles++;
  end while (!env.sm.vif.irq && cycles < SAME_CYCLE_LIMIT);
  at = env.cycle();
  if (cycles >= SAME_CYCLE_LIMIT) blh_top_log::error("irq did not rise");
endtask

// Finish a TAP access started over the pins and return its error flag
task pin_finish(output bit error);
  bit [31:0] rdata;
  bit core_in_reset;
  pin_regacc_status(rdata, error, core_in_reset);
  if (core_in_reset) blh_top_log::error("TAP status reports core in reset");
endtask

// End a run at once with BUDGET, which sets IRQ_STATUS.done
task set_irq_done();
  env.apb.write(blh_top_regs::BUDGET, 32'h1);
  env.scoreboard.budget_write(1);
  env.apb.write(blh_top_regs::part_cost(GENERIC_PART), 32'h5);
  env.scoreboard.cost[GENERIC_PART] = 5;
  env.apb.write(blh_top_regs::CMD_START, 32'h1 << GENERIC_PART);
  env.wait_cycles(60);
  env.apb.read_check(blh_top_regs::IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.done after a refused run");
  env.sm.dones.delete();
endtask

// Measure, from the ports only, the cycle offset from an anchor falling edge
// to the cycle in which a TAP write lands, expressed as the completion cycle
// of an APB write that lands with it. Both masters reach irq through the one
// register-file port, so the APB write to IRQ_ENABLE gives the irq latency
// and the TAP write to IRQ_ENABLE is then placed against it.
task calibrate_tap_write(output int tap_offset);
  longint unsigned apb_done;
  longint unsigned irq_rise;
  longint unsigned anchor;
  int irq_latency;
  bit error;

  // Latency from an APB write to IRQ_ENABLE to irq
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h0);
  env.wait_cycles(4);
  if (env.sm.vif.irq) blh_top_log::error("irq high with IRQ_ENABLE clear");
  fork
    env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1);
    port_apb_write_cycle(apb_done);
    port_irq_cycle(irq_rise);
  join
  irq_latency = int'(irq_rise - apb_done);
  blh_top_log::info($sformatf("APB write to irq: %0d cycles", irq_latency));
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h0);
  env.wait_cycles(4);

  // The same write from the TAP, updated at an anchor edge
  pin_regacc_request(2'd2, blh_top_regs::IRQ_ENABLE, 32'h1);
  @(negedge env.part_vif.clk);
  anchor = env.cycle();
  fork
    pin_update();
    port_irq_cycle(irq_rise);
  join
  pin_finish(error);
  if (error) blh_top_log::error("TAP write of IRQ_ENABLE refused");
  tap_offset = int'(irq_rise - anchor) - irq_latency;
  blh_top_log::info($sformatf("TAP update at the anchor lands with an APB write completing %0d cycles later",
                              tap_offset));
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h0);
  env.wait_cycles(4);
  if (tap_offset < int'(APB_WRITE_CYCLES) + 1) begin
    blh_top_log::error($sformatf("TAP offset %0d leaves no room for the APB setup", tap_offset));
  end
endtask

// One TAP write and one APB write, the APB write completing offset cycles
// after the TAP write lands
task same_cycle_trial(int tap_offset, int offset, bit [15:0] apb_addr, bit [31:0] apb_value,
                      bit [31:0] tap_value, output bit tap_error);
  longint unsigned anchor;
  longint unsigned apb_done;
  pin_regacc_request(2'd2, blh_top_regs::HOLD_LIMIT, tap_value);
  @(negedge env.part_vif.clk);
  anchor = env.cycle();
  fork
    pin_update();
    begin
      bit [31:0] unused;
      bit error;
      env.wait_cycles(tap_offset + offset - APB_WRITE_CYCLES);
      env.apb.transfer(1, apb_addr, apb_value, 4'hF, unused, error, 0, 1);
      if (error) blh_top_log::error($sformatf("APB write of %h refused", apb_addr));
    end
    port_apb_write_cycle(apb_done);
  join
  if (int'(apb_done - anchor) != tap_offset + offset) begin
    blh_top_log::error($sformatf("APB write completed %0d cycles after the anchor, wanted %0d",
                                 apb_done - anchor, tap_offset + offset));
  end
  pin_finish(tap_error);
endtask

// Clear the lock and every register with a warm reset
task warm_reset_unlock();
  env.part_vif.rst_n = 1'b0;
  env.wait_cycles(20);
  env.part_vif.rst_n = 1'b1;
  env.wait_cycles(20);
  env.apb.read_check(blh_top_regs::LOCK, 32'h0, 32'h1, "LOCK after rst_n");
endtask

task apb_tap_same_cycle();
  int tap_offset;
  bit tap_error;
  bit [31:0] word;

  program_globals();
  pins_take();
  pin_trst(1'b0);
  #100ns;
  env.tap.vif.remote_tms = 1'b1;
  #10ns;
  pin_trst(1'b1);
  pin_idle_from_reset();
  env.apb.strict_waits = 1;

  // Place the TAP write in clk cycles from the ports
  set_irq_done();
  calibrate_tap_write(tap_offset);

  // Same register: APB first and TAP second in one cycle, so the TAP value stays
  for (int offset = -1; offset <= 1; offset++) begin
    bit [31:0] apb_value = 32'hA000_0000 | 32'(offset + 1);
    bit [31:0] tap_value = 32'hB000_0000 | 32'(offset + 1);
    same_cycle_trial(tap_offset, offset, blh_top_regs::HOLD_LIMIT, apb_value, tap_value,
                     tap_error);
    if (tap_error) blh_top_log::error($sformatf("TAP write refused at offset %0d", offset));
    env.apb.read(blh_top_regs::HOLD_LIMIT, word);
    blh_top_log::info($sformatf("offset %0d: HOLD_LIMIT %h", offset, word));
    blh_top_log::check($sformatf("HOLD_LIMIT with the APB write %0d cycles after the TAP write",
                                 offset), word, (offset <= 0) ? tap_value : apb_value);
  end

  // The lock set by APB in the same cycle refuses the TAP write
  for (int offset = -1; offset <= 1; offset++) begin
    bit [31:0] tap_value = 32'hC000_0000 | 32'(offset + 1);
    bit refused = (offset >= 0);
    same_cycle_trial(tap_offset, -offset, blh_top_regs::LOCK, 32'h4C4F_434B, tap_value,
                     tap_error);
    env.apb.read(blh_top_regs::HOLD_LIMIT, word);
    blh_top_log::info($sformatf("lock %0d cycles ahead: TAP error %0b, HOLD_LIMIT %h", offset,
                                tap_error, word));
    blh_top_log::check($sformatf("TAP error with the lock set %0d cycles ahead", offset),
                       tap_error, refused);
    blh_top_log::check($sformatf("HOLD_LIMIT with the lock set %0d cycles ahead", offset), word,
                       refused ? 32'hFFFF_FFFF : tap_value);
    warm_reset_unlock();
  end

  pins_release();
  env.apb.write(blh_top_regs::HOLD_LIMIT, 32'hFFFF_FFFF);
  env.wait_cycles(20);
  env.sm.dones.delete();
endtask

// ---------------------------------------------------------------------------
// TAP pause states
// ---------------------------------------------------------------------------

// Step the TAP through a list of TMS values
task pin_walk(string path);
  foreach (path[i]) pin_tms(path[i] == "1");
endtask

// Shift bits of a register with TMS low, the last one optionally leaving
task pin_shift_part(int unsigned first, int unsigned count, bit [63:0] data_in, bit leave,
                    inout bit [63:0] data_out);
  bit tdo;
  for (int unsigned i = first; i < first + count; i++) begin
    pin_tick(leave && i == first + count - 1, data_in[i], tdo);
    data_out[i] = tdo;
  end
endtask

// Take every pause and exit-2 state and the arcs that ordinary scans skip,
// with scans split across the pauses that must still shift and update as one
task tap_pause();
  bit [63:0] data_out;
  bit [63:0] request;
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;
  bit [31:0] value = 32'h0000_3A5C;

  pins_take();
  pin_trst(1'b0);
  #100ns;
  env.tap.vif.remote_tms = 1'b1;
  #10ns;
  pin_trst(1'b1);
  pin_idle_from_reset();

  // IDCODE through Capture-DR to Exit1-DR, a pause, then the whole shift
  blh_top_log::info("IDCODE scan with a pause before the shift");
  pin_walk("101010");
  data_out = '0;
  pin_shift_part(0, 32, 64'(0), 1, data_out);
  blh_top_log::check("IDCODE after a pause", data_out[31:0], TAP_IDCODE);

  // Leave through Pause-DR, Exit2-DR and Update-DR, then Select-IR to reset
  pin_walk("011111");
  if (pin_state != TAP_TLR) blh_top_log::error($sformatf("TAP state %0d, wanted reset", pin_state));
  pin_ir = blh_tap_agent::IR_IDCODE;
  pin_walk("0");

  // REGACC into IR, paused twice
  blh_top_log::info("REGACC instruction scan with pauses");
  pin_walk("1101010");
  data_out = '0;
  pin_shift_part(0, 3, 64'(blh_tap_agent::IR_REGACC), 1, data_out);
  pin_walk("01");
  if (pin_state != 14) blh_top_log::error($sformatf("TAP state %0d, wanted Exit2-IR", pin_state));
  pin_walk("0");
  pin_shift_part(3, 1, 64'(blh_tap_agent::IR_REGACC), 1, data_out);
  blh_top_log::check("IR capture across a pause", data_out[3:0], 4'b0001);
  pin_walk("0011");
  pin_ir = blh_tap_agent::IR_REGACC;

  // A REGACC write split by a pause, entered from Update-IR through Select-DR
  blh_top_log::info("REGACC write split by a pause");
  request = '0;
  request[1:0] = 2'd2;
  request[17:2] = REG_LOG_STALL_LIMIT;
  request[49:18] = value;
  pin_walk("100");
  pin_shift_part(0, 21, request, 1, data_out);
  pin_walk("0001");
  if (pin_state != TAP_EXIT1_DR + 2) begin
    blh_top_log::error($sformatf("TAP state %0d, wanted Exit2-DR", pin_state));
  end
  pin_walk("0");
  pin_shift_part(21, 29, request, 1, data_out);
  pin_walk("10");
  pin_regacc_status(rdata, error, core_in_reset);
  if (error || core_in_reset) blh_top_log::error("REGACC write split by a pause failed");
  env.apb.read_check(REG_LOG_STALL_LIMIT, value, '1, "LOG_STALL_LIMIT after a paused TAP write");
  pins_release();
  env.apb.write(REG_LOG_STALL_LIMIT, 32'h0100);
endtask

// ---------------------------------------------------------------------------
// Run settings that the other tests leave out
// ---------------------------------------------------------------------------

// Odd dividers, long dead times, three and four pulses at every ratio and the
// deepest scan-enable pipeline, each checked against the model
task cov_configs();
  blh_top_run run;
  program_globals();

  // Divider 3 with 15 cycles of dead time on both sides
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 3;
  run.cfg.dead_pre = 15;
  run.cfg.dead_post = 15;
  program_and_run(run);

  // Divider 5 with three pulses in a 1:1 domain
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 5;
  run.cfg.pulses[0] = 3;
  program_and_run(run);

  // Divider 6 with three pulses in a 1:2 domain
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 6;
  run.cfg.ratio_code[0] = 1;
  run.cfg.pulses[0] = 3;
  program_and_run(run);

  // Divider 8 with three and four pulses in 1:4 domains at depth 3
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 8;
  run.cfg.se_depth = 3;
  for (int unsigned d = 0; d < DOMAINS; d++) begin
    run.cfg.ratio_code[d] = 2;
    run.cfg.pulses[d] = (d == 0) ? 3 : 4;
  end
  program_and_run(run);
endtask

// ---------------------------------------------------------------------------
// Aborts swept across a whole run
// ---------------------------------------------------------------------------

// Start a run and abort it a number of cycles after the request, or let it
// finish when it ends first. An abort before reset_done rises gives ABORTED.
// Once reset_done has risen the release completes normally, and the
// specification leaves the result open, so either result passes.
task abort_at_offset(blh_top_run run, int unsigned offset, int unsigned expected,
                     output bit aborted);
  blh_top_done_t done;
  bit seen = 0;
  bit reset_seen = 0;
  longint abort_cycle = 0;
  longint done_cycle = -1;
  int unsigned lead = ((PARTS > 4) ? 10 : 8) + blh_pkg::UNIT_PORT_STAGES;
  int unsigned want;
  int unsigned p = run.partition;
  env.arm(run, 0);
  env.sm.request(p);
  for (int unsigned cycle = 0; cycle < offset && !seen; cycle++) begin
    env.wait_cycles(1);
    seen = env.sm.take_done(p, done);
    reset_seen |= env.part_vif.reset_done[p];
  end
  aborted = !seen;
  want = expected;

  // Abort next cycle and note the cycle of sm_done
  if (aborted) begin
    env.part_vif.cfg_stop[p] = 1'b1;
    abort_cycle = longint'(env.cycle()) + 1;
    if (env.sm.vif.done[p]) done_cycle = longint'(env.cycle());
    fork
      begin
        env.sm.abort(p);
        env.scoreboard.note_abort(p);
      end
    join_none
    for (int unsigned waited = 0; waited < 20_000 && done_cycle < 0; waited++) begin
      env.wait_cycles(1);
      if (env.sm.vif.done[p]) done_cycle = longint'(env.cycle());
    end
    env.wait_done(p, 4, done, seen);
    if (!reset_seen || done_cycle - abort_cycle >= longint'(lead)) want = MODEL_ABORTED;
    blh_top_log::info($sformatf("abort %0d cycles after the request, %0d cycles before sm_done",
                                offset, done_cycle - abort_cycle));
  end

  // Expect ABORTED unless the abort came after reset_done rose and too late
  // before sm_done
  if (seen) begin
    blh_top_log::check($sformatf("sm_result with the abort %0d cycles after the request", offset),
                       done.result, want);
  end
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_counters();
  env.wait_cycles(20);
  env.sm.reports.delete();
endtask

// Pop every record of the fail log
task drain_fail_log();
  bit [31:0] status;
  env.apb.read(blh_top_regs::FAILLOG_STATUS, status);
  repeat (status[7:0]) env.apb.write(blh_top_regs::FAILLOG_POP, 32'h1);
endtask

task abort_sweep();
  blh_top_run run;
  blh_top_done_t done;
  bit seen;
  bit aborted;
  longint unsigned start;
  int unsigned length;
  int unsigned expected;
  int unsigned p = GENERIC_PART;
  program_globals();

  // Time one short run from its request to its end
  run = generic_run(p, 1, 1, 1, 2, 0);
  run.compute();
  expected = run.model.outcome(run.expected_crc);
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  start = env.cycle();
  env.sm.request(p);
  env.wait_done(p, 20_000, done, seen);
  length = int'(env.cycle() - start);
  env.wait_released(p);
  env.disarm(p);
  env.sm.reports.delete();
  blh_top_log::info($sformatf("a short run takes %0d cycles from request to sm_done", length));

  // Abort at every cycle of the run
  for (int unsigned offset = 0; offset <= length + 2; offset++) begin
    abort_at_offset(run, offset, expected, aborted);
  end

  // Abort a failing run with diagnosis on, across its rerun
  run = generic_run(p, 2, 2, 2, 3, 0);
  run.cfg.diag_en = 1'b1;
  run.golden_flip[0] = 1'b1;
  run.compute();
  expected = run.model.outcome(run.expected_crc);
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  start = env.cycle();
  env.sm.request(p);
  env.wait_done(p, 40_000, done, seen);
  length = int'(env.cycle() - start);
  env.wait_released(p);
  env.disarm(p);
  env.sm.reports.delete();
  drain_fail_log();
  blh_top_log::info($sformatf("a run with a rerun takes %0d cycles", length));
  for (int unsigned offset = length / 2; offset <= length; offset += 3) begin
    abort_at_offset(run, offset, expected, aborted);
    drain_fail_log();
  end
endtask

// ---------------------------------------------------------------------------
// Quiesce waits that expire
// ---------------------------------------------------------------------------

// Request a run whose fence misbehaves and check the result and fault code
task quiesce_expiry(blh_tb_handshake_knobs_t fence, int unsigned expected, string what);
  blh_top_run run;
  blh_top_done_t done;
  blh_top_report_t report;
  blh_tb_part_knobs_t knobs;
  bit seen;
  int unsigned p = GENERIC_PART;

  run = generic_run(p, 1, 2, 2, 4, 0);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  knobs = env.part_vif.knobs[p];
  knobs.fence = fence;
  env.part_vif.knobs[p] = knobs;
  env.wait_cycles(8);
  env.sm.request(p);
  env.wait_done(p, 20_000, done, seen);
  if (seen) blh_top_log::check({"sm_result with ", what}, done.result, expected);
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error({"no fault report with ", what});
  else blh_top_log::check({"fault code with ", what}, report.code, expected);
  if (env.part_vif.clamp[p] || env.part_vif.reset_req[p] || env.part_vif.scan_en[p]) begin
    blh_top_log::error({"partition touched with ", what});
  end
  env.disarm(p);
  knobs.fence = HANDSHAKE_DEFAULT;
  env.part_vif.knobs[p] = knobs;
  env.wait_cycles(40);
endtask

// A quiesce_ack that never rises gives QUIESCE_TIMEOUT, and one stuck high
// before the request gives ACK_STUCK; neither touches the partition
task quiesce_timeouts();
  blh_tb_handshake_knobs_t fence;
  blh_top_run run;
  program_globals();
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, 200);

  fence = HANDSHAKE_DEFAULT;
  fence.never_rise = 1'b1;
  quiesce_expiry(fence, MODEL_QUIESCE_TIMEOUT, "a quiesce_ack that never rises");

  fence = HANDSHAKE_DEFAULT;
  fence.stuck_high = 1'b1;
  quiesce_expiry(fence, MODEL_ACK_STUCK, "a quiesce_ack stuck high");

  // The partition runs normally afterwards
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, 32'hFFFF);
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  program_and_run(run);
endtask

// ---------------------------------------------------------------------------
// Budget written while a run is held
// ---------------------------------------------------------------------------

// Two runs of cost 2 under a budget of 3 hold one of them. The budget is then
// lowered to 2 and raised again while that run is held, and both runs must
// finish with the model's result.
task budget_held();
  blh_top_run runs[2];
  blh_top_done_t done;
  bit seen;
  bit [31:0] held;
  int unsigned parts[2] = '{1, 2};
  program_globals();

  foreach (parts[i]) begin
    int unsigned p = parts[i];
    env.apb.write(blh_top_regs::part_cost(p), 32'h102);
    env.scoreboard.cost[p] = 2;
    runs[i] = generic_run(p, 2, 24, 24, 8, 0);
    runs[i].compute();
    env.program_config(runs[i]);
    env.program_table(runs[i]);
    env.arm(runs[i], 0);
  end
  foreach (parts[i]) env.sm.request(parts[i]);
  env.wait_cycles(300);

  // Hold one run, then lower and raise the budget while it is held
  env.apb.write(blh_top_regs::BUDGET, 3);
  env.scoreboard.budget_write(3);
  held = 0;
  for (int unsigned cycle = 0; cycle < 2000 && held == 0; cycle++) begin
    env.wait_cycles(20);
    env.apb.read(blh_top_regs::HELD, held);
  end
  if (held == 0) blh_top_log::error("no run held under a budget of 3");
  env.apb.write(blh_top_regs::BUDGET, 2);
  env.scoreboard.budget_write(2);
  env.wait_cycles(200);
  env.apb.read(blh_top_regs::HELD, held);
  if (held == 0) blh_top_log::error("no run held under a budget of 2");
  env.apb.write(blh_top_regs::BUDGET, 100);
  env.scoreboard.budget_write(100);

  // Both runs finish as the model says
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    env.wait_done(p, 200_000, done, seen);
    if (seen) begin
      blh_top_log::check($sformatf("partition %0d sm_result", p), done.result,
                         runs[i].model.outcome(runs[i].expected_crc));
    end
    env.wait_released(p);
    env.disarm(p);
  end
  env.check_counters();
endtask

// ---------------------------------------------------------------------------
// Fault reports that set and clear every bit of the failing interval
// ---------------------------------------------------------------------------

task fault_intervals();
  blh_top_run run;
  int unsigned failing[2] = '{12, 1};
  program_globals();

  // Fail interval 12 alone, then interval 1 alone
  foreach (failing[i]) begin
    run = generic_run(GENERIC_PART, 13, 1, 1, 4, 0);
    run.golden_flip[failing[i]] = 1'b1;
    blh_top_log::info($sformatf("run of 13 intervals failing interval %0d", failing[i]));
    program_and_run(run);
    if (run.model.result != MODEL_FAIL || run.model.fail_bitmap != 16'(1 << failing[i])) begin
      blh_top_log::error($sformatf(
                         "model gives result %0d bitmap %h for a flipped golden in interval %0d",
                         run.model.result,
                         run.model.fail_bitmap,
                         failing[i]
                         ));
    end
  end
endtask
