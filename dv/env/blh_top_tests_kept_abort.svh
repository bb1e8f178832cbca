// Aborts that meet a run end kept through a warm reset, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_kept_abort(output bit handled);
  handled = 1;
  case (name)
    "reset_kept_end_abort": reset_kept_end_abort();
    default: handled = 0;
  endcase
endtask

// Runs whose end the reset keeps, and whether a request waits behind them
localparam int KEPT_PASS = 0;
localparam int KEPT_FAIL = 1;
localparam int KEPT_FAIL_REQUEST = 2;
localparam int KEPT_PASS_REQUEST = 3;
localparam int KEPT_VARIANTS = 4;

// rst_n falls this many cycles after quiesce_req, so the freeze meets the
// run in its release wait
localparam int KEPT_LEAD = 2;
localparam int KEPT_SWEEP_AFTER = 8;
localparam int KEPT_END_LIMIT = 2000;
localparam int KEPT_QUIET_CYCLES = 40;
localparam int KEPT_LONG_PULSE = 12;

blh_kept_end_model kept_model;
longint kept_fall;
longint kept_done_cycles[$];
int unsigned kept_done_results[$];
bit kept_watch_on;
bit kept_quiesce_rose;
int kept_abort_edge;
int kept_status_edges[$];
bit kept_status_values[$];
int unsigned kept_inputs_open;
int unsigned kept_cases;
int unsigned kept_outcomes[6];
bit kept_clear_seen;
int kept_clear_first;
int kept_clear_last;

function string kept_variant_name(int unsigned variant);
  case (variant)
    KEPT_PASS: return "passing run";
    KEPT_FAIL: return "failing run";
    KEPT_FAIL_REQUEST: return "failing run with a request";
    default: return "passing run with a request";
  endcase
endfunction

// Edge of the warm reset that ends the cycle of a sample at the given cycle
function int kept_edge_of(longint at);
  return int'(at - kept_fall + 1);
endfunction

// Hold the release wait open with an acknowledge that does not fall
function void kept_handshakes(bit stuck);
  blh_tb_part_knobs_t knobs;
  set_handshakes(ONCE_PART, 2, 5, 2, 2, 0);
  knobs = env.part_vif.knobs[ONCE_PART];
  knobs.fence.never_fall = stuck;
  env.part_vif.knobs[ONCE_PART] = knobs;
endfunction

// Record every sm_done of the partition and any rise of quiesce_req
task kept_watch();
  bit quiesce_q = env.part_vif.quiesce_req[ONCE_PART];
  while (kept_watch_on) begin
    env.wait_cycles(1);
    if (env.sm.vif.done[ONCE_PART]) begin
      kept_done_cycles.push_back(longint'(env.cycle()));
      kept_done_results.push_back(env.sm.vif.result[ONCE_PART]);
    end
    if (env.part_vif.quiesce_req[ONCE_PART] && !quiesce_q) kept_quiesce_rose = 1;
    quiesce_q = env.part_vif.quiesce_req[ONCE_PART];
  end
endtask

// Drive sm_test_req high in the cycle that ends at the given edge
task kept_request_at(int at);
  while (kept_edge_of(longint'(env.cycle())) < at) env.wait_cycles(1);
  env.sm.vif.test_req[ONCE_PART] = 1'b1;
  env.wait_cycles(1);
  env.sm.vif.test_req[ONCE_PART] = 1'b0;
  kept_inputs_open--;
endtask

// Read STATUS back to back until the given edge and note bit 4 with the
// edge that ends each read's PREADY cycle
task kept_status_reads(int last_edge);
  while (kept_edge_of(
      longint'(env.cycle())
  ) < last_edge) begin
    bit [31:0] rdata;
    bit error;
    env.apb.transfer(0, blh_top_regs::window(ONCE_PART, blh_top_regs::STATUS), 0, 0, rdata, error,
                     0, 1);
    if (error) blh_top_log::error("STATUS read refused");
    kept_status_edges.push_back(kept_edge_of(longint'(env.cycle()) - 1));
    kept_status_values.push_back(rdata[4]);
  end
endtask

// Place the abort at the given edge, on sm_abort or as a CMD_ABORT write set
// up in that cycle, note the edge at which it acts, then read STATUS
task kept_abort_at(bit software, int at, int status_until);
  while (kept_edge_of(longint'(env.cycle())) < at) env.wait_cycles(1);
  if (software) begin
    bit [31:0] rdata;
    bit error;
    env.apb.transfer(1, blh_top_regs::CMD_ABORT, 32'h1 << ONCE_PART, 4'hF, rdata, error, 0, 1);
    if (error) blh_top_log::error("CMD_ABORT write refused");
    kept_abort_edge = kept_edge_of(longint'(env.cycle()) - 1);
  end else begin
    env.sm.vif.abort[ONCE_PART] = 1'b1;
    env.wait_cycles(1);
    env.sm.vif.abort[ONCE_PART] = 1'b0;
    kept_abort_edge = at;
  end
  if (software) kept_status_reads(status_until);
  kept_inputs_open--;
endtask

// Drop the agent's copies of the ends and reports that the test has taken
function void kept_drop_agent_ends();
  blh_top_done_t done;
  while (env.sm.take_done(
      ONCE_PART, done
  )) begin
  end
endfunction

function void kept_model_check(string what, string reason);
  if (reason != "") blh_top_log::error({what, ": ", reason});
endfunction

// One warm reset of width cycles on a run in its release wait, with the
// abort at one edge and, for a variant with a request, sm_test_req at the
// first edge that takes it
task kept_point(blh_top_run run, int unsigned variant, bit software, int width, int abort_at);
  int unsigned p = ONCE_PART;
  bit held = (variant == KEPT_FAIL || variant == KEPT_FAIL_REQUEST);
  bit with_request = (variant == KEPT_FAIL_REQUEST || variant == KEPT_PASS_REQUEST);
  int unsigned own_result = run.model.outcome(run.expected_crc);
  int unsigned interval = (own_result == MODEL_FAIL) ? run.model.lowest_fail() : 0;
  int edge_high = warm_edge_high(width);
  int window_end;
  int request_at;
  int cleanup_at = 0;
  longint released;
  longint unused;
  int unsigned ends_due;
  bit [31:0] word;
  blh_top_report_t report;
  string seen = "";
  string what = $sformatf(
      "%s, rst_n of %0d cycles, %s at edge %0d",
      kept_variant_name(
          variant
      ),
      width,
      software ? "CMD_ABORT set up" : "sm_abort",
      abort_at
  );

  kept_model = new(edge_high, WARM_END_LENGTH, REACH_STAGES, own_result, interval, held, MODEL_CRC);
  request_at = kept_model.first_taken_edge();
  window_end = kept_model.kept_edge() + KEPT_SWEEP_AFTER;

  // Run into the release wait with the acknowledge held high
  env.sm.dones.delete();
  env.sm.reports.delete();
  env.sm.ready_percent = held ? 0 : 100;
  end_program(run);
  kept_handshakes(1);
  env.arm(run, 0);
  env.sm.request(p);
  once_wait_port("quiesce_req", PORT_QUIESCE_RISE, unused);
  once_wait_port("quiesce_req fall", PORT_QUIESCE_FALL, released);
  kept_fall = released + KEPT_LEAD;
  while (longint'(env.cycle()) < kept_fall) env.wait_cycles(1);

  // Watch the ends and place the inputs
  kept_done_cycles.delete();
  kept_done_results.delete();
  kept_status_edges.delete();
  kept_status_values.delete();
  kept_quiesce_rose = 0;
  kept_watch_on = 1;
  fork
    kept_watch();
  join_none
  kept_inputs_open = with_request ? 2 : 1;
  if (!software) kept_inputs_open++;
  fork
    kept_abort_at(software, abort_at, window_end);
  join_none
  if (with_request) begin
    fork
      kept_request_at(request_at);
    join_none
  end
  if (!software) begin
    fork
      begin
        kept_status_reads(window_end);
        kept_inputs_open--;
      end
    join_none
  end

  // Warm reset in the release wait
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;
  warm_assert(1);
  fork
    begin
      env.wait_cycles(width);
      warm_release();
    end
    begin
      env.wait_cycles(WARM_FREEZE_EDGE);
      if (env.part_vif.clamp[p] || env.part_vif.quiesce_req[p] || !env.part_vif.quiesce_ack[p]) begin
        blh_top_log::error({what, ": the run is not in its release wait at the freeze"});
      end
    end
  join
  wait (freeze_watch_done);
  wait (kept_inputs_open == 0);
  while (kept_edge_of(longint'(env.cycle())) < window_end) env.wait_cycles(1);

  // Cancel a request that the held report keeps pending
  kept_model.request(with_request ? request_at : 0);
  kept_model.abort(kept_abort_edge);
  if (kept_model.request_pending()) begin
    cleanup_at = kept_edge_of(longint'(env.cycle()));
    env.sm.vif.abort[p] = 1'b1;
    env.wait_cycles(1);
    env.sm.vif.abort[p] = 1'b0;
    kept_model.abort(cleanup_at);
  end
  blh_top_log::info($sformatf(
                    "%s: abort acts at edge %0d, expect %s%s",
                    what,
                    kept_abort_edge,
                    kept_model.describe(),
                    (cleanup_at != 0) ? $sformatf(
                        ", cancelled at edge %0d", cleanup_at
                    ) : ""
                    ));

  // Take the ends
  ends_due = kept_model.ends_due();
  for (
      int waited = 0; waited < KEPT_END_LIMIT && kept_done_cycles.size() < ends_due; waited++
  ) begin
    env.wait_cycles(1);
  end
  env.wait_cycles(KEPT_QUIET_CYCLES);
  if (kept_done_cycles.size() != ends_due) begin
    blh_top_log::error($sformatf(
                       "%s: %0d sm_done, expected %0d", what, kept_done_cycles.size(), ends_due));
  end
  foreach (kept_done_cycles[i]) begin
    seen = {
      seen,
      $sformatf(" sm_done %0d at edge %0d", kept_done_results[i], kept_edge_of(kept_done_cycles[i]))
    };
    kept_model_check(what, kept_model.on_done(
                     kept_edge_of(kept_done_cycles[i]), kept_done_results[i]));
  end

  // Take the reports once they may go
  env.sm.ready_percent = 100;
  env.wait_cycles(KEPT_QUIET_CYCLES);
  while (env.sm.take_report(
      p, report
  )) begin
    seen = {seen, $sformatf(", report %0d", report.code)};
    kept_model_check(what, kept_model.on_report(report.code, report.interval));
  end
  blh_top_log::info({what, ": seen", seen});
  foreach (kept_status_edges[i]) begin
    kept_model_check(what, kept_model.on_status(kept_status_edges[i], kept_status_values[i]));
  end
  kept_model_check(what, kept_model.finish());
  if (kept_quiesce_rose) blh_top_log::error({what, ": quiesce_req rose after the reset"});
  if (kept_model.guarded_clear_edge() != 0) begin
    int after = kept_model.guarded_clear_edge() - kept_model.kept_edge();
    if (!kept_clear_seen || after < kept_clear_first) kept_clear_first = after;
    if (!kept_clear_seen || after > kept_clear_last) kept_clear_last = after;
    kept_clear_seen = 1;
  end
  kept_outcomes[int'(kept_model.request_state)]++;
  kept_cases++;

  // RESULT follows the last end, and STATUS shows nothing left of the reset
  if (kept_done_results.size() > 0) begin
    env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
    blh_top_log::check({what, ": RESULT.result"}, word[3:0],
                       kept_done_results[kept_done_results.size()-1]);
  end
  env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), word);
  kept_model_check(what, kept_model.on_status_settled(word[4]));
  blh_top_log::check({what, ": STATUS pending, running and recovering"}, word & 32'h23, 0);

  // Let the acknowledge fall and leave the partition idle
  kept_watch_on = 0;
  env.wait_cycles(1);
  kept_drop_agent_ends();
  kept_handshakes(0);
  env.wait_released(p);
  once_quiet(what);
endtask

// Sweep the abort over every edge from the first of the warm reset until
// after the kept end's sm_done, on both routes, for each variant
task reset_kept_end_abort();
  blh_top_run runs[2];
  int widths[$];
  longint started = longint'(env.cycle());
  watchdog_cycles = 8_000_000;
  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;
  kept_cases = 0;
  kept_clear_seen = 0;
  kept_outcomes = '{default: 0};
  widths.push_back(1);
  widths.push_back(KEPT_LONG_PULSE);

  // A passing and a failing run of one interval. A request after the reset
  // finds EXPECTED_CRC at its reset value and ends with CRC without touching
  // the partition, so the table's CRC must differ from it.
  runs[0] = phase_run(ONCE_PART, 1, 1, 3);
  runs[1] = phase_run(ONCE_PART, 1, 2, 3);
  runs[1].golden_flip[0] = 1'b1;
  foreach (runs[i]) begin
    runs[i].compute();
    if (runs[i].expected_crc == 0) begin
      blh_top_log::error("the CRC of the table is the reset value of EXPECTED_CRC");
    end
  end
  blh_top_log::check("model result of the passing run", runs[0].model.outcome(runs[0].expected_crc),
                     MODEL_PASS);
  blh_top_log::check("model result of the failing run", runs[1].model.outcome(runs[1].expected_crc),
                     MODEL_FAIL);

  foreach (widths[w]) begin
    for (int unsigned variant = 0; variant < KEPT_VARIANTS; variant++) begin
      blh_top_run run = (variant == KEPT_FAIL || variant == KEPT_FAIL_REQUEST) ? runs[1] : runs[0];
      int leave = warm_edge_high(widths[w]) + blh_kept_end_model::leave_after_high(REACH_STAGES);
      int last = leave + WARM_END_LENGTH + KEPT_SWEEP_AFTER;
      for (int unsigned route = 0; route < 2; route++) begin
        blh_top_log::info($sformatf(
                          "%s, rst_n of %0d cycles, %s at edges 1 to %0d",
                          kept_variant_name(
                              variant
                          ),
                          widths[w],
                          route ? "CMD_ABORT" : "sm_abort",
                          last
                          ));
        for (int at = 1; at <= last; at++) kept_point(run, variant, route == 1, widths[w], at);
      end
    end
  end
  set_handshakes(ONCE_PART);
  env.apb.strict_waits = 1;

  blh_top_log::info($sformatf(
                    "%0d cases in %0d cycles: request none %0d, dropped %0d, cancelled %0d, open %0d, admitted %0d",
                    kept_cases,
                    longint'(env.cycle()) - started,
                    kept_outcomes[int'(blh_kept_end_model::REQUEST_NONE)],
                    kept_outcomes[int'(blh_kept_end_model::REQUEST_DROPPED)],
                    kept_outcomes[int'(blh_kept_end_model::REQUEST_CANCELLED)],
                    kept_outcomes[int'(blh_kept_end_model::REQUEST_OPEN)],
                    kept_outcomes[int'(blh_kept_end_model::REQUEST_ADMITTED)]
                    ));
  blh_top_log::info($sformatf(
                    "STATUS bit 4 first read clear %0d to %0d edges after the kept end's sm_done",
                    kept_clear_first,
                    kept_clear_last
                    ));
endtask
