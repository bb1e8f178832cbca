// Result codes and fault reports at the safety-manager port, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_results(output bit handled);
  handled = 1;
  case (name)
    "result_codes": result_codes();
    "fault_interval_bits": fault_interval_bits();
    "fault_intervals": fault_intervals();
    default: handled = 0;
  endcase
endtask

localparam int unsigned GAP_QUIESCE_TIMEOUT = 64;
localparam int unsigned GAP_RESET_TIMEOUT = 60;
localparam int unsigned GAP_TIMER_PERIOD = 64;

// Partitions of the request tests: the one under test, its competitor, and
// a masked partition whose PENDING bit shows a timer expiry
localparam int unsigned MEET_PART = 1;
localparam int unsigned MEET_RIVAL = 2;
localparam int unsigned MEET_WITNESS = 3;
localparam int unsigned MEET_PRIO = 2;
localparam int unsigned MEET_RIVAL_PRIO = 1;
localparam int unsigned MEET_COST = 2;
localparam int unsigned MEET_BUDGET = 3;

localparam int unsigned CLASS_SAFETY = 0;
localparam int unsigned CLASS_SOFTWARE = 1;
localparam int unsigned CLASS_TIMER = 2;

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------

// Wait for one run end and check the result, RESULT and the fault report
task gap_expect_end(int unsigned p, int unsigned result, bit report, string what,
                    int unsigned limit = 20000, int unsigned interval = 0);
  blh_top_done_t done;
  blh_top_report_t item;
  bit seen;
  bit [31:0] word;
  env.wait_done(p, limit, done, seen);
  if (!seen) return;
  blh_top_log::check($sformatf("partition %0d sm_result of %s", p, what), done.result, result);
  env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
  blh_top_log::check($sformatf("partition %0d RESULT of %s", p, what), word[3:0], result);
  env.wait_report(p, report ? 4000 : 200, item, seen);
  if (report && !seen) begin
    blh_top_log::error($sformatf("partition %0d: no fault report for %s", p, what));
  end else if (report) begin
    blh_top_log::check($sformatf("partition %0d fault code of %s", p, what), item.code, result);
    blh_top_log::check($sformatf("partition %0d fault interval of %s", p, what), item.interval,
                       interval);
  end else if (seen) begin
    blh_top_log::error($sformatf("partition %0d: fault report code %0d for %s", p, item.code, what));
  end
endtask

bit gap_watch_stop;

// Flag any change at a partition that must stay in mission mode, apart from
// quiesce_req when allowed, until gap_watch_stop is set
task gap_watch_mission(int unsigned p, bit quiesce_allowed, string what);
  bit reported = 0;
  while (!gap_watch_stop) begin
    env.wait_cycles(1);
    if (!reported && (env.part_vif.clamp[p] || env.part_vif.scan_en[p] ||
                      env.part_vif.reset_req[p] || env.part_vif.cg_en[p] != '1 ||
                      (!quiesce_allowed && env.part_vif.quiesce_req[p]))) begin
      blh_top_log::error($sformatf(
                         "partition %0d touched by %s: quiesce_req %b clamp %b scan_en %b reset_req %b cg_en %b",
                         p,
                         what,
                         env.part_vif.quiesce_req[p],
                         env.part_vif.clamp[p],
                         env.part_vif.scan_en[p],
                         env.part_vif.reset_req[p],
                         env.part_vif.cg_en[p]
                         ));
      reported = 1;
    end
  end
endtask

// Short BIST run, programmed but not requested
task gap_program(blh_top_run run);
  run.compute();
  env.program_config(run);
  env.program_table(run);
endtask

function void gap_set_fence(int unsigned p, blh_tb_handshake_knobs_t fence);
  blh_tb_part_knobs_t knobs = env.part_vif.knobs[p];
  knobs.fence = fence;
  env.part_vif.knobs[p] = knobs;
endfunction

function void gap_set_reset(int unsigned p, blh_tb_handshake_knobs_t reset);
  blh_tb_part_knobs_t knobs = env.part_vif.knobs[p];
  knobs.reset = reset;
  env.part_vif.knobs[p] = knobs;
endfunction

// ---------------------------------------------------------------------------
// Every result code at the done port
// ---------------------------------------------------------------------------

// A request cancelled before admission gives ABORTED and no report
task code_cancelled(int unsigned p);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.sm.request(p);
  env.wait_cycles(8);
  env.sm.abort(p);
  gap_expect_end(p, MODEL_ABORTED, 0, "a cancelled request");
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
endtask

// A cost above the budget is refused before admission with no report
task code_budget(int unsigned p);
  env.apb.write(blh_top_regs::part_cost(p), 32'h100 | 32'd101);
  env.scoreboard.cost[p] = 101;
  env.sm.request(p);
  gap_expect_end(p, MODEL_BUDGET, 0, "a cost above the budget");
  env.apb.write(blh_top_regs::part_cost(p), 32'h100 | 32'(2 + p % 3));
  env.scoreboard.cost[p] = 2 + p % 3;
endtask

// A wrong EXPECTED_CRC or an illegal setting ends the run at its snapshot
task code_snapshot_error(int unsigned p, bit illegal);
  blh_top_run run = generic_run(p, 1, 1, 1, 4, 0);
  bit [31:0] crc;
  int unsigned expected;
  string what = illegal ? "a ratio code of 3" : "a wrong EXPECTED_CRC";
  if (illegal) run.cfg.ratio_code[0] = 3;
  gap_program(run);
  crc = illegal ? run.expected_crc : ~run.expected_crc;
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), crc);
  expected = run.model.outcome(crc);
  blh_top_log::check($sformatf("model result of %s", what), expected,
                     illegal ? MODEL_CONFIG : MODEL_CRC);
  env.sm.request(p);
  gap_watch_stop = 0;
  fork
    gap_watch_mission(p, 0, what);
    begin
      gap_expect_end(p, expected, 1, what);
      gap_watch_stop = 1;
    end
  join
endtask

// A fence that misbehaves gives QUIESCE_TIMEOUT or ACK_STUCK
task code_fence(int unsigned p, bit stuck);
  blh_tb_handshake_knobs_t fence = HANDSHAKE_DEFAULT;
  blh_top_run run = generic_run(p, 1, 1, 1, 4, 0);
  string what = stuck ? "a quiesce_ack stuck high" : "a quiesce_ack that never rises";
  gap_program(run);
  if (stuck) fence.stuck_high = 1'b1;
  else fence.never_rise = 1'b1;
  gap_set_fence(p, fence);
  env.wait_cycles(8);
  env.sm.request(p);
  gap_watch_stop = 0;
  fork
    gap_watch_mission(p, 1, what);
    begin
      gap_expect_end(p, stuck ? MODEL_ACK_STUCK : MODEL_QUIESCE_TIMEOUT, 1, what);
      gap_watch_stop = 1;
    end
  join
  gap_set_fence(p, HANDSHAKE_DEFAULT);
  env.wait_cycles(20);
endtask

// Pop the interval records of a sample-core run
task gap_drain_sample_records(int unsigned intervals);
  bit [31:0] info;
  int unsigned count = 0;
  forever begin
    env.apb.read(blh_top_regs::FAILLOG_INFO, info);
    if (!info[31] || count > intervals) break;
    if (info[30] || info[27:24] != 0 || info[19:16] >= intervals) begin
      blh_top_log::error($sformatf("sample partition record %0d: FAILLOG_INFO %h", count, info));
    end
    env.apb.write(blh_top_regs::FAILLOG_POP, 32'h1);
    count++;
  end
  if (count > intervals) begin
    blh_top_log::error($sformatf("sample partition run of %0d intervals left %0d records", intervals,
                                 count));
  end
  blh_top_log::info($sformatf("sample partition run left %0d interval records", count));
endtask

// Run a programmed run whose reset_done never rises to its RESET_TIMEOUT
// end, which leaves the partition faulted
task gap_fault(int unsigned p, blh_top_run run);
  blh_tb_handshake_knobs_t reset = HANDSHAKE_DEFAULT;
  reset.never_rise = 1'b1;
  gap_set_reset(p, reset);
  env.arm(run);
  env.sm.request(p);
  gap_expect_end(p, MODEL_RESET_TIMEOUT, 1, "a reset_done that never rises");
  env.scoreboard.check_complete(p);
endtask

// A reset_done that never rises faults the partition, and CMD_RECOVER
// brings it back with RECOVERED
task code_reset_timeout(int unsigned p);
  blh_top_run run = generic_run(p, 1, 2, 2, 4, 0);
  gap_program(run);
  gap_fault(p, run);
  env.apb.read_check(blh_top_regs::FAULTED, 32'h1 << p, 32'h1 << p, "FAULTED after the timeout");
  if (!env.part_vif.clamp[p] || !env.part_vif.reset_req[p] || !env.part_vif.quiesce_req[p]) begin
    blh_top_log::error($sformatf("partition %0d released its outputs while faulted", p));
  end

  // The sample core's response is not modelled here, so its interval
  // records are only checked for partition and kind
  if (p == 0 && env.part_vif.sample_select) gap_drain_sample_records(run.cfg.intervals);

  // Recover
  gap_set_reset(p, HANDSHAKE_DEFAULT);
  env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
  gap_expect_end(p, MODEL_RECOVERED, 1, "CMD_RECOVER");
  env.wait_released(p);
  env.disarm(p);
  env.apb.read_check(blh_top_regs::FAULTED, 0, 32'h1 << p, "FAULTED after CMD_RECOVER");
endtask

task result_codes();
  int unsigned full_parts[2] = '{0, GENERIC_PART};
  program_globals();
  env.apb.strict_waits = 0;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, GAP_QUIESCE_TIMEOUT);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 400);

  // Codes 4 to 9, then 2 and 3, on the sample partition and a generic one
  foreach (full_parts[i]) begin
    int unsigned p = full_parts[i];
    blh_top_log::info($sformatf("partition %0d: result codes 4 to 9, 2 and 3", p));
    code_snapshot_error(p, 0);
    code_snapshot_error(p, 1);
    code_fence(p, 0);
    code_reset_timeout(p);
    code_fence(p, 1);
    code_cancelled(p);
    code_budget(p);
  end

  // Codes 4, 9, 2 and 4 again set and clear every result bit of the others
  for (int unsigned p = 0; p < PARTS; p++) begin
    if (p == 0 || p == GENERIC_PART) continue;
    blh_top_log::info($sformatf("partition %0d: result codes 4, 9, 2 and 4", p));
    code_snapshot_error(p, 0);
    code_fence(p, 1);
    code_cancelled(p);
    code_snapshot_error(p, 0);
  end

  // Each partition still passes a run
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, 32'hFFFF);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 32'hFFFF);
  program_and_run(generic_run(GENERIC_PART, 1, 2, 2, 4, 0));
endtask

// ---------------------------------------------------------------------------
// Lowest failing interval on the fault port
// ---------------------------------------------------------------------------

// Reports name intervals 5, 9 and 6, then 0 for a CRC error, so the upper
// bits of sm_fault_interval rise and fall
task fault_interval_bits();
  bit [15:0] failing[3] = '{16'h0020, 16'h0A00, 16'h0440};
  int unsigned lowest[3] = '{5, 9, 6};
  program_globals();
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  foreach (failing[i]) begin
    blh_top_run run = generic_run(GENERIC_PART, 12, 2, 2, 6, 0);
    run.golden_flip = failing[i];
    blh_top_log::info($sformatf("run of 12 intervals with goldens %h flipped", failing[i]));
    program_and_run(run);
    blh_top_log::check("model bitmap", run.model.fail_bitmap, failing[i]);
    blh_top_log::check("model lowest failing interval", run.model.lowest_fail(), lowest[i]);
  end
  code_snapshot_error(GENERIC_PART, 0);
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
