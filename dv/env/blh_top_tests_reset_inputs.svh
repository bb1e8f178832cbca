// Safety-manager inputs at a warm reset release, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_reset_inputs(output bit handled);
  handled = 1;
  case (name)
    "reset_warm_sm_inputs": reset_warm_sm_inputs();
    "reset_warm_sm_edges": reset_warm_sm_edges();
    default: handled = 0;
  endcase
endtask

// Cycles rst_n is low. An input is lost at edges H to H' + 2 and taken from
// edge H' + 3.
localparam int SM_RESET_WIDTH = 8;

bit sm_quiesce_watch_on;
bit sm_quiesce_rose;

// Note any quiesce_req rise of p
task sm_watch_quiesce(int unsigned p);
  sm_quiesce_rose = 0;
  while (sm_quiesce_watch_on) begin
    env.wait_cycles(1);
    if (env.part_vif.quiesce_req[p]) sm_quiesce_rose = 1;
  end
endtask

// Warm reset with every partition in service, then sm_test_req[p] high from
// the given edge after rst_n rises for length edges
task sm_request_at_release(int unsigned p, int unsigned first_edge, int unsigned length);
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;
  warm_assert();
  env.wait_cycles(SM_RESET_WIDTH);

  // Release at a falling edge, so the next rising edge is the first
  warm_release();
  env.wait_cycles(first_edge - 1);
  env.sm.vif.test_req[p] = 1'b1;
  env.wait_cycles(length);
  env.sm.vif.test_req[p] = 1'b0;
  wait (freeze_watch_done);
  env.wait_cycles(4);
endtask

// Requests that only the internal warm reset sees are lost, and one from
// the first edge after it lifts is taken
task reset_warm_sm_inputs();
  int unsigned p = GENERIC_PART;
  bit [7:0] zero_entry[$];
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  bit [31:0] pending;
  bit [31:0] running;

  // Rising clk edges, from edge H, that fall in the internal warm reset, and
  // the first edge after it
  int unsigned edges_in_reset = warm_edge_high(SM_RESET_WIDTH) + 2 - SM_RESET_WIDTH;
  int unsigned first_live_edge = edges_in_reset + 1;

  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;
  sm_quiesce_watch_on  = 1;
  fork
    sm_watch_quiesce(p);
  join_none

  // Request only at the edges inside the internal reset
  for (int unsigned length = 1; length <= edges_in_reset; length++) begin
    blh_top_log::info($sformatf("sm_test_req high at the first %0d edges after rst_n rises", length
                      ));
    sm_request_at_release(p, 1, length);
    env.apb.read_check(blh_top_regs::PENDING, 0, '1, $sformatf(
                       "PENDING after a request at the first %0d edges", length));
    env.apb.read_check(blh_top_regs::RUNNING, 0, '1, $sformatf(
                       "RUNNING after a request at the first %0d edges", length));
    env.wait_cycles(1500);
    check_no_done(p, "for a request seen only inside the internal warm reset");
    if (sm_quiesce_rose) begin
      blh_top_log::error(
          $sformatf(
          "partition %0d quiesced for a request seen only inside the internal warm reset", p));
    end
  end

  // Request at the first edge past the internal reset
  blh_top_log::info($sformatf("sm_test_req high at edge %0d after rst_n rises", first_live_edge));
  sm_request_at_release(p, first_live_edge, 1);
  env.apb.read(blh_top_regs::PENDING, pending);
  env.apb.read(blh_top_regs::RUNNING, running);
  if (!pending[p] && !running[p]) begin
    blh_top_log::error($sformatf(
                       "partition %0d: request at edge %0d after rst_n rose neither pending nor running",
                       p,
                       first_live_edge
                       ));
  end

  // The window and table hold their reset values, a zero table whose CRC is
  // not the zero EXPECTED_CRC
  for (int unsigned index = 0; index < 20; index++) zero_entry.push_back(8'h00);
  if (blh_crc32c_model::of_bytes(zero_entry) == 32'h0) begin
    blh_top_log::error("model CRC of a zero table entry is zero, so the run end is not known");
  end
  env.wait_done(p, 4000, done, seen);
  if (seen) blh_top_log::check("result of the request after the reset", done.result, MODEL_CRC);
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error($sformatf("partition %0d: no fault report for the CRC error", p));
  else blh_top_log::check("fault code of the CRC error", report.code, MODEL_CRC);
  if (sm_quiesce_rose) begin
    blh_top_log::error($sformatf("partition %0d quiesced for a run with a CRC error", p));
  end
  sm_quiesce_watch_on = 0;
  env.wait_cycles(2);
  env.apb.strict_waits = 1;
endtask

// ---------------------------------------------------------------------------
// Requests and aborts at each edge around a warm reset
// ---------------------------------------------------------------------------

// Edges of a warm reset, numbered from the first that samples rst_n low.
// The guard freezes after edge 3 + S and the internal reset asserts after
// edge 5 + S. With H' the larger of H and 4 + S, the inputs are taken again
// from edge H' + 3, and the guard thaws after edge H' + 8 (H' + 6 + S past
// two stages).
localparam int EDGES_FREEZE = WARM_FREEZE_EDGE;
localparam int EDGES_RESET = WARM_RESET_EDGE;
localparam int EDGES_FIRST_TAKEN = 3;
localparam int EDGES_THAW = WARM_THAW_AFTER_HIGH;

// A transfer that the freeze holds is taken in the first unfrozen cycle,
// and PREADY follows two cycles later for a read and one for a write
localparam int EDGES_HELD_READ_READY = EDGES_THAW + 2;
localparam int EDGES_HELD_WRITE_READY = EDGES_THAW + 1;

// Sweep from 3 edges before edge 1 to the first edge after the internal
// reset asserts, and from 3 edges before edge H to 6 after it. The long
// pulse rises after the first sweep has ended.
localparam int EDGES_BEFORE = 3;
localparam int EDGES_AFTER = 6;
localparam int EDGES_FALL_LAST = EDGES_RESET + 1;
localparam int EDGES_LONG_WIDTH = EDGES_FALL_LAST + EDGES_BEFORE;
localparam int EDGES_LEAD = 8;
localparam int EDGES_LEAD_STEP = 3;
localparam int EDGES_LEAD_STEPS = 4;
localparam int EDGES_END_LIMIT = 4000;
localparam int EDGES_QUIET = 300;

localparam int unsigned EDGES_RUN_PART = GENERIC_PART;
localparam int unsigned EDGES_REQUEST_PART = GENERIC_PART + 1;

// What the safety manager sees of a request
localparam int REQUEST_BEFORE = 0;
localparam int REQUEST_DROPPED = 1;
localparam int REQUEST_LOST = 2;
localparam int REQUEST_TAKEN = 3;

// APB access in the first cycle after rst_n rises or after the guard thaws
localparam int ACCESS_READ_RISE = 0;
localparam int ACCESS_WRITE_RISE = 1;
localparam int ACCESS_READ_THAW = 2;
localparam int ACCESS_WRITE_THAW = 3;
localparam int ACCESS_KINDS = 4;

longint edges_crc_delay;
int unsigned edges_cases;
int unsigned edges_outcomes[4];
int unsigned edges_access;
bit [31:0] edges_rerun_limit;
int unsigned edges_watch_generation;
longint edges_done_cycles[$];
int unsigned edges_done_results[$];

function string edges_request_name(int outcome);
  case (outcome)
    REQUEST_BEFORE: return "sm_done before the internal reset";
    REQUEST_DROPPED: return "dropped with the scheduler state";
    REQUEST_LOST: return "not sampled";
    default: return "taken after the reset";
  endcase
endfunction

// Record every sm_done of p with its cycle until the generation changes
task edges_watch(int unsigned p, int unsigned generation);
  while (generation == edges_watch_generation) begin
    env.wait_cycles(1);
    if (generation != edges_watch_generation) break;
    if (env.sm.vif.done[p]) begin
      edges_done_cycles.push_back(longint'(env.cycle()));
      edges_done_results.push_back(env.sm.vif.result[p]);
    end
  end
endtask

task edges_watch_start(int unsigned p);
  int unsigned generation;
  edges_done_cycles.delete();
  edges_done_results.delete();
  edges_watch_generation++;
  generation = edges_watch_generation;
  fork
    edges_watch(p, generation);
  join_none
endtask

// Drop the agent's copies of the ends that the watch has taken
task edges_watch_stop(int unsigned p);
  blh_top_done_t done;
  edges_watch_generation++;
  while (env.sm.take_done(
      p, done
  )) begin
  end
endtask

// Drive sm_test_req or sm_abort of p high at edge number edge of the warm
// reset whose rst_n falls in cycle fall. Cycle fall ends at edge 1.
task edges_pulse(bit abort, int unsigned p, longint fall, int edge_number);
  longint at = fall + edge_number - 1;
  if (longint'(env.cycle()) > at) begin
    blh_top_log::error($sformatf("edge %0d of the warm reset has passed", edge_number));
    return;
  end
  while (longint'(env.cycle()) < at) env.wait_cycles(1);
  if (abort) begin
    env.scoreboard.note_abort(p);
    env.part_vif.cfg_stop[p] = 1'b1;
    env.sm.vif.abort[p] = 1'b1;
  end else begin
    env.sm.vif.test_req[p] = 1'b1;
  end
  env.wait_cycles(1);
  env.sm.vif.abort[p] = 1'b0;
  env.sm.vif.test_req[p] = 1'b0;
endtask

// Start an APB access in the first cycle after rst_n rises, which is the
// calling falling edge, or in the first cycle after the thaw, and check its
// wait states. A write goes to RERUN_LIMIT, which the case reads back.
task edges_first_access(int unsigned access, int width, longint fall);
  int high = width + 1;
  int high_late = warm_edge_high(width);
  bit write = (access == ACCESS_WRITE_RISE || access == ACCESS_WRITE_THAW);
  bit at_thaw = (access == ACCESS_READ_THAW || access == ACCESS_WRITE_THAW);
  bit before_reset = 0;
  int expected_waits = write ? 1 : 2;
  bit [31:0] value = $urandom % 32'hFF_FFFF;
  bit [31:0] rdata;
  bit error;
  bit strict = env.apb.strict_waits;
  string kind = "read";
  string what;

  // A transfer whose first access cycle ends at edge 3 + S or earlier is
  // taken before the freeze, and any later one waits for the thaw
  if (write) kind = "write";
  if (at_thaw) begin
    while (longint'(env.cycle()) < fall + high_late + EDGES_THAW) env.wait_cycles(1);
    what = $sformatf("APB %s in the first cycle after the thaw", kind);
  end else begin
    what = $sformatf("APB %s in the first cycle after rst_n rises", kind);
    if (high + 1 <= EDGES_FREEZE) before_reset = 1;
    else
      expected_waits = high_late - high + (write ? EDGES_HELD_WRITE_READY : EDGES_HELD_READ_READY);
  end
  env.apb.strict_waits = 0;
  env.apb.transfer(write, write ? REG_RERUN_LIMIT : blh_top_regs::ID, value, 4'hF, rdata, error, 0,
                   1);
  env.apb.strict_waits = strict;
  blh_top_log::info($sformatf(
                    "%s: %0d wait states, expected %0d", what, env.apb.last_waits, expected_waits));
  blh_top_log::check({what, ": wait states"}, env.apb.last_waits, expected_waits);
  blh_top_log::check({what, ": PSLVERR"}, error, 0);
  if (!write) blh_top_log::check({what, ": data"}, rdata, 32'h424C_0100);

  // A write carried out before the internal reset is cleared by it
  edges_rerun_limit = (write && !before_reset) ? value : 32'hFF_FFFF;
endtask

// Warm reset of width cycles whose rst_n falls in cycle fall, with an APB
// access in the first cycle after it
task edges_warm_reset(int width, longint fall);
  int unsigned access = edges_access % ACCESS_KINDS;
  edges_access++;
  while (longint'(env.cycle()) < fall) env.wait_cycles(1);
  warm_assert(1);
  env.wait_cycles(width);
  warm_release();
  edges_first_access(access, width, fall);
  wait (freeze_watch_done);
endtask

// Check the registers that tell what the reset left
task edges_check_registers(int unsigned p, int unsigned result, string what);
  bit [31:0] word;
  env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
  blh_top_log::check({what, ": RESULT.result"}, word[3:0], result);
  env.apb.read(blh_top_regs::PENDING, word);
  blh_top_log::check({what, ": PENDING"}, word[p], 0);
  env.apb.read(blh_top_regs::RUNNING, word);
  blh_top_log::check({what, ": RUNNING"}, word[p], 0);
  env.apb.read_check(REG_RERUN_LIMIT, edges_rerun_limit, '1, {"RERUN_LIMIT after ", what});
endtask

// A request with no reset, which ends with a CRC error from the scheduler;
// return the cycles from the request to its sm_done
task edges_reference(output longint delay);
  int unsigned q = EDGES_REQUEST_PART;
  longint requested;
  blh_top_report_t report;
  bit seen;
  env.sm.dones.delete();
  env.sm.reports.delete();
  edges_watch_start(q);
  env.wait_cycles(1);
  requested = longint'(env.cycle());
  env.sm.vif.test_req[q] = 1'b1;
  env.wait_cycles(1);
  env.sm.vif.test_req[q] = 1'b0;
  for (int i = 0; i < EDGES_END_LIMIT && edges_done_cycles.size() == 0; i++) env.wait_cycles(1);
  env.wait_cycles(EDGES_QUIET);
  delay = 0;
  if (edges_done_cycles.size() != 1) begin
    blh_top_log::error($sformatf(
                       "request with no reset: %0d sm_done, expected 1", edges_done_cycles.size()));
  end else begin
    delay = edges_done_cycles[0] - requested;
    blh_top_log::check("request with no reset: sm_result", edges_done_results[0], MODEL_CRC);
  end
  edges_watch_stop(q);
  env.wait_report(q, EDGES_END_LIMIT, report, seen);
  if (!seen) blh_top_log::error("request with no reset: no fault report");
  else blh_top_log::check("request with no reset: fault code", report.code, MODEL_CRC);
endtask

// sm_test_req of an idle partition high at one edge of a warm reset. A
// request that survives ends with a CRC error, because the reset value of
// EXPECTED_CRC does not match the table, so the partition is never touched.
task edges_request_case(string side, int edge_number, int width);
  int unsigned q = EDGES_REQUEST_PART;
  int high_late = warm_edge_high(width);
  longint fall;
  int outcome;
  int unsigned ends;
  blh_top_report_t report;
  bit seen;
  string what = $sformatf(
      "sm_test_req[%0d] at edge %0d, rst_n of %0d cycles (%s)", q, edge_number, width, side
  );

  // Expected outcome
  if (edge_number <= 0) begin
    outcome = (edge_number + edges_crc_delay <= EDGES_RESET) ? REQUEST_BEFORE : REQUEST_DROPPED;
  end else if (edge_number <= EDGES_RESET) begin
    outcome = REQUEST_DROPPED;
  end else if (edge_number < high_late + EDGES_FIRST_TAKEN) begin
    outcome = REQUEST_LOST;
  end else begin
    outcome = REQUEST_TAKEN;
  end
  ends = (outcome == REQUEST_BEFORE || outcome == REQUEST_TAKEN) ? 1 : 0;
  blh_top_log::info($sformatf(
                    "case %0d, cycle %0d: %s, expect %s",
                    edges_cases,
                    env.cycle(),
                    what,
                    edges_request_name(
                        outcome
                    )
                    ));

  // Reset with the request on its edge
  env.sm.dones.delete();
  env.sm.reports.delete();
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;
  sm_quiesce_rose = 0;
  edges_watch_start(q);
  fall = longint'(env.cycle()) + EDGES_LEAD + ((edge_number < 0) ? -edge_number : 0);
  fork
    edges_pulse(0, q, fall, edge_number);
  join_none
  edges_warm_reset(width, fall);

  // Take the ends and the report
  if (ends != 0) begin
    for (int i = 0; i < EDGES_END_LIMIT && edges_done_cycles.size() == 0; i++) env.wait_cycles(1);
  end
  env.wait_cycles(EDGES_QUIET);
  if (edges_done_cycles.size() != ends) begin
    blh_top_log::error($sformatf(
                       "%s: %0d sm_done, expected %0d", what, edges_done_cycles.size(), ends));
  end else if (ends != 0) begin
    blh_top_log::check({what, ": sm_result"}, edges_done_results[0], MODEL_CRC);
    if (outcome == REQUEST_BEFORE) begin
      blh_top_log::check({what, ": sm_done cycle after the request"},
                         edges_done_cycles[0] - (fall + edge_number - 1), edges_crc_delay);
    end else begin
      blh_top_log::info(
          $sformatf("%s: sm_done %0d cycles after rst_n fell", what, edges_done_cycles[0] - fall));
    end
  end
  edges_watch_stop(q);
  if (ends != 0) begin
    env.wait_report(q, EDGES_END_LIMIT, report, seen);
    if (!seen) begin
      blh_top_log::error({what, ": no fault report"});
    end else begin
      blh_top_log::check({what, ": fault code"}, report.code, MODEL_CRC);
      blh_top_log::check({what, ": fault interval"}, report.interval, 0);
    end
  end
  if (env.sm.take_report(q, report)) begin
    blh_top_log::error($sformatf("%s: fault report code %0d", what, report.code));
  end
  if (sm_quiesce_rose) blh_top_log::error({what, ": quiesce_req rose"});
  edges_check_registers(q, (outcome == REQUEST_TAKEN) ? MODEL_CRC : MODEL_NONE, what);
  edges_outcomes[outcome]++;
  edges_cases++;
endtask

// sm_abort of a partition in mid-shift high at one edge of a warm reset.
// The partition is out of service at the freeze, so the run ends once
// through recovery with RECOVERED whenever the abort comes, and an abort
// during the recovery finds no run to end.
task edges_abort_case(string side, int edge_number, int width, blh_top_run run);
  int unsigned p = EDGES_RUN_PART;
  longint fall;
  bit reached;
  bit [31:0] word;
  string what = $sformatf(
      "sm_abort[%0d] at edge %0d, rst_n of %0d cycles (%s)", p, edge_number, width, side
  );
  blh_top_log::info($sformatf(
                    "case %0d, cycle %0d: %s, expect RECOVERED", edges_cases, env.cycle(), what));

  // Run into mid-shift; the reset kept the table
  env.sm.dones.delete();
  env.sm.reports.delete();
  program_globals(200);
  env.program_config(run);
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
  env.arm(run);
  env.sm.request(p);
  wait_phases('{p}, '{PHASE_SHIFT}, 100000, reached);
  if (!reached) return;

  // Reset with the abort on its edge. The lead varies from case to case, so
  // that the freeze falls in different parts of a load and capture window.
  expect_recover = '0;
  expect_faulted = '0;
  expect_recover[p] = 1'b1;
  expect_scan_state = expect_recover;
  fall = longint'(env.cycle()) + EDGES_LEAD + EDGES_LEAD_STEP * (edges_cases % EDGES_LEAD_STEPS);
  fork
    edges_pulse(1, p, fall, edge_number);
  join_none
  edges_warm_reset(width, fall);

  // One end and one report, both RECOVERED
  check_recovery(p, EDGES_END_LIMIT);
  end_check_quiet(p, what);
  edges_check_registers(p, MODEL_RECOVERED, what);
  edges_cases++;
endtask

// A request taken after a warm reset waits behind the recovery of its
// partition, and an abort in the recovery's release wait cancels it. The
// cancel ends with ABORTED and no report, the recovery goes on, and it ends
// with RECOVERED and its own report.
localparam int EDGES_RELEASE_LATENCY = 200;
localparam int EDGES_RELEASE_AFTER = 20;

task edges_cancel_in_recovery(blh_top_run run);
  int unsigned p = EDGES_RUN_PART;
  blh_tb_part_knobs_t knobs = env.part_vif.knobs[p];
  blh_tb_handshake_knobs_t fence = knobs.fence;
  blh_top_done_t done;
  longint fall;
  longint released = -1;
  bit reached;
  bit seen;
  string what = "an abort in a recovery's release wait, with a request behind the recovery";
  blh_top_log::info($sformatf("case %0d, cycle %0d: %s", edges_cases, env.cycle(), what));

  // Run into mid-shift with a slow quiesce_ack fall, then reset
  env.sm.dones.delete();
  env.sm.reports.delete();
  program_globals(200);
  env.program_config(run);
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
  fence.fall_latency = 16'(EDGES_RELEASE_LATENCY);
  gap_set_fence(p, fence);
  env.arm(run);
  env.sm.request(p);
  wait_phases('{p}, '{PHASE_SHIFT}, 100000, reached);
  if (!reached) return;
  expect_recover = '0;
  expect_faulted = '0;
  expect_recover[p] = 1'b1;
  expect_scan_state = expect_recover;
  fall = longint'(env.cycle()) + EDGES_LEAD;
  edges_warm_reset(EDGES_LONG_WIDTH, fall);

  // Request behind the recovery, and abort once quiesce_req has fallen
  env.sm.request(p);
  for (int i = 0; i < EDGES_END_LIMIT && released < 0; i++) begin
    env.wait_cycles(1);
    if (!env.part_vif.quiesce_req[p]) released = longint'(env.cycle());
  end
  if (released < 0) begin
    blh_top_log::error({what, ": quiesce_req never fell in the recovery"});
    return;
  end
  env.wait_cycles(EDGES_RELEASE_AFTER);
  if (env.sm.take_done(p, done)) begin
    blh_top_log::error($sformatf("%s: sm_done %0d before the abort", what, done.result));
  end
  if (!env.part_vif.quiesce_ack[p]) begin
    blh_top_log::error({what, ": quiesce_ack fell before the abort"});
  end
  env.sm.abort(p);

  // The cancel, then the recovery with the only report
  env.wait_done(p, EDGES_RELEASE_LATENCY, done, seen);
  if (seen) blh_top_log::check({what, ": sm_result of the cancel"}, done.result, MODEL_ABORTED);
  check_recovery(p, EDGES_END_LIMIT);
  end_check_quiet(p, what);
  edges_check_registers(p, MODEL_RECOVERED, what);
  gap_set_fence(p, knobs.fence);
  edges_cases++;
endtask

task reset_warm_sm_edges();
  int unsigned p = EDGES_RUN_PART;
  int unsigned q = EDGES_REQUEST_PART;
  int high_long = EDGES_LONG_WIDTH + 1;
  int short_last = warm_edge_high(1) + EDGES_FIRST_TAKEN;
  int end_edge;
  blh_top_run request_run;
  blh_top_run run;
  longint repeated;
  longint started = longint'(env.cycle());
  watchdog_cycles = 1_000_000;
  env.sm.ready_percent = 100;
  edges_cases = 0;
  edges_outcomes = '{0, 0, 0, 0};
  edges_access = 0;
  edges_rerun_limit = 32'hFF_FFFF;

  // Give q a table whose CRC is not the reset value of EXPECTED_CRC
  request_run = generic_run(q, 1, 1, 1, 4, 0);
  request_run.compute();
  if (request_run.expected_crc == 0) begin
    blh_top_log::error("the CRC of the request table is the reset value of EXPECTED_CRC");
  end
  env.write_entry(q, 0, request_run.entries[0]);

  // Time the CRC end of a request twice with no reset
  edges_reference(edges_crc_delay);
  edges_reference(repeated);
  blh_top_log::check("cycles from a request to its CRC end, repeated", repeated, edges_crc_delay);
  blh_top_log::info($sformatf(
                    "a request ends with CRC %0d cycles after it is taken", edges_crc_delay));

  // Requests around the fall and the rise of a long pulse, and across a one-cycle pulse
  sm_quiesce_watch_on = 1;
  fork
    sm_watch_quiesce(q);
  join_none
  for (int e = 1 - EDGES_BEFORE; e <= EDGES_FALL_LAST; e++) begin
    edges_request_case("fall", e, EDGES_LONG_WIDTH);
  end
  for (int e = high_long - EDGES_BEFORE; e <= high_long + EDGES_AFTER; e++) begin
    edges_request_case("rise", e, EDGES_LONG_WIDTH);
  end
  for (int e = 1 - EDGES_BEFORE; e <= short_last; e++) begin
    edges_request_case("one-cycle pulse", e, 1);
  end

  // Requests whose CRC end falls at edge 5 + S, the last before the
  // internal reset, and at the edge after it
  end_edge = EDGES_RESET - int'(edges_crc_delay);
  for (int e = end_edge; e <= end_edge + 1; e++)
    edges_request_case("end at the reset", e, EDGES_LONG_WIDTH);
  if (edges_outcomes[REQUEST_BEFORE] == 0) blh_top_log::error("no request ended before the reset");
  sm_quiesce_watch_on = 0;
  blh_top_log::info($sformatf(
                    "requests: %0d ended before the reset, %0d dropped, %0d not sampled, %0d taken after it",
                    edges_outcomes[REQUEST_BEFORE],
                    edges_outcomes[REQUEST_DROPPED],
                    edges_outcomes[REQUEST_LOST],
                    edges_outcomes[REQUEST_TAKEN]
                    ));

  // Aborts of a run in mid-shift around the fall and the rise
  run = phase_run(p, 2, 12, 6);
  run.compute();
  env.program_table(run);
  for (int e = 1 - EDGES_BEFORE; e <= EDGES_FALL_LAST; e++) begin
    edges_abort_case("fall", e, EDGES_LONG_WIDTH, run);
  end
  for (int e = high_long - EDGES_BEFORE; e <= high_long + EDGES_AFTER; e++) begin
    edges_abort_case("rise", e, EDGES_LONG_WIDTH, run);
  end
  edges_cancel_in_recovery(run);
  blh_top_log::info($sformatf(
                    "%0d cases in %0d cycles", edges_cases, longint'(env.cycle()) - started));
endtask
