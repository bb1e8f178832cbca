// Diagnosis and fail-log tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_diag(output bit handled);
  handled = 1;
  case (name)
    "diag_rerun": diag_rerun();
    "diag_log_full": diag_log_full();
    "diag_multi": diag_multi();
    "dr09_boundaries": dr09_boundaries();
    default: handled = 0;
  endcase
endtask

// One fail-log record as read over APB
typedef struct {
  bit kind;
  int unsigned partition;
  int unsigned interval;
  int unsigned pattern;
  bit [63:0] expected;
  bit [63:0] actual;
} diag_record_t;

// One rerun as the partition ports show it, first to last shift
typedef struct {
  int unsigned partition;
  int unsigned interval;
  longint unsigned first;
  longint unsigned last;
} diag_rerun_t;

// Records popped from the fail log, in log order
diag_record_t diag_log[$];
bit diag_draining;
bit diag_pop_enable;
int unsigned diag_pop_gap;

// Port monitor of every watched run
bit diag_monitoring;
blh_run_model diag_watch[PARTS];
int unsigned diag_shift_count[PARTS];
int unsigned diag_gap_normal[PARTS];
longint unsigned diag_load_end[PARTS];
longint unsigned diag_interval_start[PARTS];
longint unsigned diag_first_rerun[PARTS];
longint unsigned diag_reset_rise[PARTS];
bit diag_reset_q[PARTS];
diag_rerun_t diag_open_rerun[PARTS];
bit diag_rerun_open[PARTS];
diag_rerun_t diag_reruns[$];

// Stall figures per partition, in cycles beyond the capture-window gap
int unsigned diag_boundaries[PARTS];
int diag_boundary_sum[PARTS];
int diag_boundary_max[PARTS];
int diag_boundary_over[PARTS];
int unsigned diag_bounded[PARTS];
int diag_bounded_max[PARTS];
int diag_interval_min[PARTS];
int diag_inner_sum[PARTS];
int diag_inner_max[PARTS];
int diag_rerun_max[PARTS];

// Prefetch latency bound of the boundary check
int diag_prefetch_bound;
bit diag_check_boundaries;

// Window registers of every partition as last programmed, reset values first
blh_run_config diag_window[PARTS];

// Background loops of the tests
bit diag_toggling;
bit diag_toggler_running;
bit diag_cycling;
bit diag_cycling_done;
int unsigned diag_admissions;

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------

// Start the port monitor and the fail-log drain
task diag_start_threads(bit pop_enable, int unsigned pop_gap);
  diag_log.delete();
  diag_reruns.delete();
  diag_pop_enable = pop_enable;
  diag_pop_gap = pop_gap;
  diag_monitoring = 1;
  diag_draining = 1;
  fork
    diag_monitor();
    diag_drain();
  join_none
endtask

task diag_stop_threads();
  diag_monitoring = 0;
  diag_draining   = 0;
  env.wait_cycles(80);
endtask

// Read the head record; valid is 0 when the log is empty
task diag_read_head(output bit valid, output diag_record_t record);
  bit [31:0] info;
  bit [31:0] word [4];
  env.apb.read(blh_top_regs::FAILLOG_INFO, info);
  valid = info[31];
  record.kind = info[30];
  record.partition = info[27:24];
  record.interval = info[19:16];
  record.pattern = info[11:0];
  record.expected = '0;
  record.actual = '0;
  if (!valid) return;
  env.apb.read(blh_top_regs::FAILLOG_EXP_LO, word[0]);
  env.apb.read(blh_top_regs::FAILLOG_EXP_HI, word[1]);
  env.apb.read(blh_top_regs::FAILLOG_ACT_LO, word[2]);
  env.apb.read(blh_top_regs::FAILLOG_ACT_HI, word[3]);
  record.expected = {word[1], word[0]};
  record.actual   = {word[3], word[2]};
endtask

// Pop the head record into diag_log
task diag_pop(output bit got);
  diag_record_t record;
  diag_read_head(got, record);
  if (!got) return;
  env.apb.write(blh_top_regs::FAILLOG_POP, 1);
  diag_log.push_back(record);
endtask

// Pop records while the drain is enabled, one per pop gap
task diag_drain();
  while (diag_draining) begin
    bit got = 0;
    if (diag_pop_enable) diag_pop(got);
    if (!got) env.wait_cycles(8);
    else if (diag_pop_gap > 0) env.wait_cycles(diag_pop_gap);
  end
endtask

// Pop until the log is empty and hold every record popped
task diag_empty_log(int unsigned limit = 64);
  bit got = 1;
  for (int unsigned i = 0; i < limit && got; i++) diag_pop(got);
endtask

// Fields of FAILLOG_STATUS
task diag_log_status(output int unsigned entries, output int unsigned dropped);
  bit [31:0] word;
  env.apb.read(blh_top_regs::FAILLOG_STATUS, word);
  entries = word[7:0];
  dropped = word[31:16];
endtask

// Wait until FAILLOG_STATUS shows a number of entries
task diag_wait_entries(int unsigned count, int unsigned limit);
  int unsigned entries;
  int unsigned dropped;
  int unsigned waited = 0;
  forever begin
    diag_log_status(entries, dropped);
    if (entries == count) return;
    if (waited >= limit) begin
      blh_top_log::error(
          $sformatf("fail log holds %0d records, waited %0d cycles for %0d", entries, waited, count
          ));
      return;
    end
    env.wait_cycles(16);
    waited += 16;
  end
endtask

// Check the records of partition p in seen against the first count of expected
function void diag_compare(string what, int unsigned p, diag_record_t seen[$],
                           blh_model_record_t expected[$], int unsigned count);
  int unsigned n = 0;
  foreach (seen[i]) begin
    if (seen[i].partition != p) continue;
    if (n >= count) begin
      blh_top_log::error($sformatf(
                         "%s: partition %0d record %0d (kind %0d interval %0d pattern %0d) beyond the %0d expected",
                         what,
                         p,
                         n,
                         seen[i].kind,
                         seen[i].interval,
                         seen[i].pattern,
                         count
                         ));
    end else begin
      blh_model_record_t record = expected[n];
      string label = $sformatf("%s: partition %0d record %0d", what, p, n);
      blh_top_log::check({label, " kind"}, seen[i].kind, record.kind);
      blh_top_log::check({label, " interval"}, seen[i].interval, record.interval);
      blh_top_log::check({label, " pattern"}, seen[i].pattern, record.kind ? record.pattern : 0);
      blh_top_log::check({label, " expected"}, seen[i].expected, record.expected);
      blh_top_log::check({label, " actual (known bits)"}, seen[i].actual & ~record.actual_unknown,
                         record.actual & ~record.actual_unknown);
    end
    n++;
  end
  if (n != count) begin
    blh_top_log::error(
        $sformatf("%s: partition %0d has %0d records in the log, expected %0d", what, p, n, count));
  end else begin
    blh_top_log::info($sformatf("%s: partition %0d, %0d records match the model", what, p, n));
  end
endfunction

// Program a run's table and the window registers that differ from what the
// partition holds, to keep the large build's register traffic short
task diag_program(blh_top_run run);
  int unsigned offsets[$];
  int unsigned p = run.partition;
  run.compute();
  if (diag_window[p] == null) diag_window[p] = new();
  run.cfg.reg_offsets(offsets);
  foreach (offsets[i]) begin
    bit [31:0] word = run.cfg.reg_word(offsets[i]);
    if (word != diag_window[p].reg_word(offsets[i])) begin
      env.apb.write(blh_top_regs::window(p, offsets[i]), word);
    end
  end
  diag_window[p] = run.cfg.copy();
  env.program_table(run);
endtask

// Arm the checkers and the port monitor for a programmed run
task diag_arm(blh_top_run run, bit keep_stats = 0);
  blh_timing_model timing = new();
  int unsigned p = run.partition;
  env.arm(run, 0);
  timing.from_config(run.cfg);
  diag_watch[p] = run.model;
  diag_shift_count[p] = 0;
  diag_gap_normal[p] = timing.next_shift();
  diag_rerun_open[p] = 0;
  diag_first_rerun[p] = 0;
  diag_reset_rise[p] = 0;
  if (keep_stats) return;
  diag_boundaries[p] = 0;
  diag_boundary_sum[p] = 0;
  diag_boundary_max[p] = 0;
  diag_boundary_over[p] = 0;
  diag_bounded[p] = 0;
  diag_bounded_max[p] = 0;
  diag_interval_min[p] = 'h7FFF_FFFF;
  diag_inner_sum[p] = 0;
  diag_inner_max[p] = 0;
  diag_rerun_max[p] = 0;
endtask

// Wait for the run's sm_done and check its result and scan stream
task diag_wait_end(blh_top_run run, int unsigned result, bit complete = 1,
                   int unsigned limit = 400000);
  blh_top_done_t done;
  bit seen;
  int unsigned p = run.partition;
  env.wait_done(p, limit, done, seen);
  if (seen) begin
    blh_top_log::check($sformatf("partition %0d sm_result", p), done.result, result);
    env.wait_released(p);
    if (complete) env.scoreboard.check_complete(p);
  end
  env.disarm(p);
endtask

// Check RESULT and the fault report of a run that ended
task diag_check_end(blh_top_run run, int unsigned result, bit overflow, bit check_bitmap = 1,
                    int unsigned pass_wait = 200);
  bit [31:0] word;
  blh_top_report_t report;
  bit seen;
  int unsigned p = run.partition;

  // Check RESULT
  env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
  blh_top_log::check($sformatf("partition %0d RESULT.result", p), word[3:0], result);
  blh_top_log::check($sformatf("partition %0d RESULT.diag_overflow", p), word[4], overflow);
  if (check_bitmap) begin
    blh_top_log::check($sformatf("partition %0d RESULT.bitmap", p), word[31:16],
                       run.model.fail_bitmap);
  end
  blh_top_log::info($sformatf("partition %0d RESULT %h", p, word));

  // Check the fault report
  env.wait_report(p, (result == MODEL_PASS) ? pass_wait : 20000, report, seen);
  if (result == MODEL_PASS) begin
    if (seen) blh_top_log::error($sformatf("partition %0d: fault report after a PASS", p));
    return;
  end
  if (!seen) begin
    blh_top_log::error($sformatf("partition %0d: no fault report for result %0d", p, result));
    return;
  end
  blh_top_log::check($sformatf("partition %0d fault code", p), report.code, result);
  if (result == MODEL_FAIL) begin
    blh_top_log::check($sformatf("partition %0d fault interval", p), report.interval,
                       run.model.lowest_fail());
  end
endtask

// Check IRQ_STATUS bits under a mask, then clear them
task diag_check_irq(bit [31:0] expected, bit [31:0] mask, string what);
  env.apb.read_check(blh_top_regs::IRQ_STATUS, expected, mask, what);
  env.apb.write(blh_top_regs::IRQ_STATUS, 32'h1F);
endtask

// Follow the shift pulses of every watched run against its model
task diag_monitor();
  while (diag_monitoring) begin
    env.wait_cycles(1);
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (diag_watch[p] == null) continue;
      if (env.part_vif.reset_req[p] && !diag_reset_q[p]) diag_reset_rise[p] = env.cycle();
      diag_reset_q[p] = env.part_vif.reset_req[p];
      if (env.part_vif.shift_pulse[p]) diag_shift(p);
    end
  end
endtask

// Classify one shift pulse and measure the gap before each load
function void diag_shift(int unsigned p);
  blh_model_shift_t item;
  blh_run_model model = diag_watch[p];
  longint unsigned now = env.cycle();
  int unsigned index = diag_shift_count[p];
  int unsigned length = model.cfg.chain_length;
  diag_shift_count[p]++;
  if (index >= model.shifts.size()) return;
  item = model.shifts[index];

  // Measure the gap before the first shift of every load
  if (item.shift == 0 && index > 0) begin
    int stall = int'(now - diag_load_end[p]) - int'(diag_gap_normal[p]);
    if (item.pass == PASS_NORMAL && item.pattern == 0) begin
      int interval_cycles = int'(diag_load_end[p] - diag_interval_start[p] + diag_gap_normal[p]);
      int allowed = diag_allowed_loss(p, interval_cycles);
      diag_boundaries[p]++;
      diag_boundary_sum[p] += stall;
      if (stall > diag_boundary_max[p]) diag_boundary_max[p] = stall;
      if (interval_cycles < diag_interval_min[p]) diag_interval_min[p] = interval_cycles;
      if (allowed >= 0) begin
        diag_bounded[p]++;
        if (stall > diag_bounded_max[p]) diag_bounded_max[p] = stall;
      end
      if (diag_check_boundaries && allowed >= 0 && stall > allowed) begin
        diag_boundary_over[p]++;
        blh_top_log::error($sformatf(
                           "partition %0d: boundary before interval %0d lost %0d cycles, %0d allowed",
                           p,
                           item.interval,
                           stall,
                           allowed
                           ));
      end
    end else if (item.pass == PASS_NORMAL) begin
      diag_inner_sum[p] += stall;
      if (stall > diag_inner_max[p]) diag_inner_max[p] = stall;
    end else if (item.pass != PASS_FLUSH && !(item.pass == PASS_RERUN && item.pattern == 0)) begin
      if (stall > diag_rerun_max[p]) diag_rerun_max[p] = stall;
    end
  end
  if (item.shift == 0 && item.pass == PASS_NORMAL && item.pattern == 0) begin
    diag_interval_start[p] = now;
  end

  // Open and close the rerun spans
  if (item.pass == PASS_RERUN && item.pattern == 0 && item.shift == 0) begin
    if (diag_first_rerun[p] == 0) diag_first_rerun[p] = now;
    diag_open_rerun[p].partition = p;
    diag_open_rerun[p].interval = item.interval;
    diag_open_rerun[p].first = now;
    diag_rerun_open[p] = 1;
  end
  if (item.pass == PASS_RERUN_FLUSH && item.shift == length - 1 && diag_rerun_open[p]) begin
    diag_open_rerun[p].last = now;
    diag_reruns.push_back(diag_open_rerun[p]);
    diag_rerun_open[p] = 0;
  end
  if (item.shift == length - 1) diag_load_end[p] = now;
endfunction

// Boundary loss the specification allows once the next entry has arrived,
// or -1 when the interval is shorter than the prefetch bound, which the
// specification leaves open
function int diag_allowed_loss(int unsigned p, int interval_cycles);
  blh_run_config cfg = diag_watch[p].cfg;
  int gap = int'(diag_gap_normal[p]);
  if (interval_cycles < diag_prefetch_bound) return -1;
  if (3 * (int'(cfg.chain_length) - 1) * int'(cfg.divider) + 4 * gap < 11) return 2;
  return 0;
endfunction

// Check that no two reruns overlap at the partition ports
function void diag_check_reruns(int unsigned expected_count);
  diag_rerun_t spans[$] = diag_reruns;
  spans.sort(x) with (x.first);
  foreach (spans[i]) begin
    blh_top_log::info($sformatf(
                      "rerun of partition %0d interval %0d: shifts in cycles %0d to %0d",
                      spans[i].partition,
                      spans[i].interval,
                      spans[i].first,
                      spans[i].last
                      ));
    if (i > 0 && spans[i].first <= spans[i-1].last) begin
      blh_top_log::error($sformatf(
                         "rerun of partition %0d starts in cycle %0d, before the rerun of partition %0d ends in cycle %0d",
                         spans[i].partition,
                         spans[i].first,
                         spans[i-1].partition,
                         spans[i-1].last
                         ));
    end
  end
  blh_top_log::check("reruns seen at the partition ports", spans.size(), expected_count);
endfunction

// Check that no fault report is left once every run's own was taken
task diag_check_no_reports(string what);
  env.wait_cycles(200);
  foreach (env.sm.reports[i]) begin
    blh_top_log::error($sformatf(
                       "%s: extra fault report of partition %0d, code %0d",
                       what,
                       env.sm.reports[i].partition,
                       env.sm.reports[i].code
                       ));
  end
  env.sm.reports.delete();
endtask

// Flag a run whose model does not fail the intervals the test intends
function void diag_expect_bitmap(blh_top_run run, bit [15:0] bitmap);
  if (run.model.fail_bitmap != bitmap) begin
    blh_top_log::error($sformatf(
                       "partition %0d: model bitmap %h, the test needs %h",
                       run.partition,
                       run.model.fail_bitmap,
                       bitmap
                       ));
  end
endfunction

// A generic run whose intervals fail as listed: a defect in one pattern of
// the highest listed interval and flipped goldens in the others
function blh_top_run diag_failing_run(
    int unsigned p, int unsigned intervals, int unsigned min_patterns, int unsigned max_patterns,
    int unsigned length, bit [15:0] failing, bit random_timing = 1);
  blh_top_run run = generic_run(p, intervals, min_patterns, max_patterns, length, random_timing);
  int unsigned window = run.total_patterns();
  bit defect_placed = 0;
  run.cfg.diag_en = 1'b1;
  for (int k = int'(intervals) - 1; k >= 0; k--) begin
    window -= run.entries[k].patterns;
    if (failing[k] && !defect_placed) begin
      run.defect_enable = 1;
      run.defect_chain = $urandom % CHAINS;
      run.defect_position = $urandom % length;
      run.defect_window = int'(window + $urandom % run.entries[k].patterns);
      run.cfg.chain_mask[run.defect_chain] = 1'b0;
      defect_placed = 1;
    end else if (failing[k]) begin
      run.golden_flip[k] = 1'b1;
    end
  end
  return run;
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Reruns with every interval and pattern record read back (Diagnosis, Fail log)
task diag_rerun();
  blh_top_run  run;
  int unsigned entries;
  int unsigned dropped;
  program_globals();
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  diag_start_threads(1, 0);

  for (int unsigned step = 0; step < 4; step++) begin
    int unsigned p = 1 + step % (PARTS - 1);
    int unsigned intervals;
    bit [15:0] failing;
    string what;

    // Choose the failing intervals and the rerun mode
    case (step)
      0: begin
        intervals = 3;
        failing   = 16'b101;
      end
      1: begin
        intervals = 3;
        failing   = 16'b110;
      end
      2: begin
        intervals = 4;
        failing   = 16'b1001;
      end
      default: begin
        intervals = 2;
        failing   = 16'b11;
      end
    endcase
    run = diag_failing_run(p, intervals, (step == 2) ? 1 : 2, (step == 2) ? 1 : 4, 3 + $urandom % 4,
                           failing, step != 2);
    run.cfg.diag_first_only = (step == 1 || step == 3);
    what = $sformatf("rerun step %0d", step);
    diag_program(run);
    diag_expect_bitmap(run, failing);
    blh_top_log::info($sformatf(
                      "%s: partition %0d, %0d intervals, failing %b, first only %0d, %0d records expected",
                      what,
                      p,
                      intervals,
                      failing[3:0],
                      run.cfg.diag_first_only,
                      run.model.records.size()
                      ));

    // Run with the log drained as records arrive
    diag_log.delete();
    diag_reruns.delete();
    diag_arm(run);
    env.sm.request(p);
    diag_wait_end(run, MODEL_FAIL);
    for (
        int unsigned waited = 0;
        waited < 200 && diag_log.size() < run.model.records.size();
        waited++
    ) begin
      env.wait_cycles(10);
    end
    diag_compare(what, p, diag_log, run.model.records, run.model.records.size());
    diag_check_reruns(run.model.rerun_intervals.size());
    diag_check_end(run, MODEL_FAIL, 0);

    // Check the log is empty, nothing dropped, and the log interrupt was raised
    diag_log_status(entries, dropped);
    blh_top_log::check("FAILLOG_STATUS.entries after the drain", entries, 0);
    blh_top_log::check("FAILLOG_STATUS.dropped", dropped, 0);
    diag_check_irq(32'h5, 32'h1D, "IRQ_STATUS done and log, no drop or overflow");
  end
  diag_stop_threads();
  env.check_counters();
endtask

// Full fail log: drops in the normal pass, slow draining in a rerun, the
// rerun limit and an abort during a rerun (Fail log, DR-10)
task diag_log_full();
  blh_top_run fill;
  blh_top_run drop;
  blh_top_run rerun;
  bit [31:0] word;
  bit [31:0] drop_result;
  int unsigned entries;
  int unsigned dropped;
  int unsigned drops_seen;
  int unsigned stall_limit = 40;
  int unsigned rerun_limit = 2000;
  int unsigned pop_gap = 250;
  int stall;
  program_globals();
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::LOG_STALL_LIMIT, stall_limit);
  diag_start_threads(0, 0);

  // Fill the log with sixteen interval records
  blh_top_log::info("fill: sixteen failing intervals, log not drained");
  fill = generic_run(1, 16, 1, 1, 3, 0);
  fill.golden_flip = 16'hFFFF;
  diag_program(fill);
  diag_expect_bitmap(fill, 16'hFFFF);
  diag_arm(fill);
  env.sm.request(1);
  diag_wait_end(fill, MODEL_FAIL);
  diag_check_end(fill, MODEL_FAIL, 0);
  diag_wait_entries(16, 400);
  diag_log_status(entries, dropped);
  blh_top_log::check("dropped records after filling the log", dropped, 0);
  diag_check_irq(32'h5, 32'h1D, "IRQ_STATUS after filling the log");

  // Fail two intervals with the log full: each record stalls, then drops
  blh_top_log::info($sformatf(
                    "drop: two failing intervals into a full log, stall limit %0d", stall_limit));
  drop = generic_run(2, 3, 2, 2, 4, 0);
  drop.golden_flip = 16'b101;
  diag_program(drop);
  diag_expect_bitmap(drop, 16'b101);
  diag_arm(drop);
  env.sm.request(2);
  diag_wait_end(drop, MODEL_FAIL);
  diag_check_end(drop, MODEL_FAIL, 0);
  env.apb.read(blh_top_regs::window(2, blh_top_regs::RESULT), drop_result);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.entries with the log held full", entries, 16);
  blh_top_log::check("FAILLOG_STATUS.dropped after two drops", dropped, 2);
  drops_seen = dropped;
  diag_check_irq(32'h9, 32'h19, "IRQ_STATUS.log_drop after the drops");

  // Interval 0's record stalls the next pattern boundary for the stall limit
  stall = diag_inner_sum[2] + diag_boundary_sum[2];
  blh_top_log::info($sformatf(
                    "drop: pattern boundaries inside intervals stalled %0d cycles in all, limit %0d",
                    stall,
                    stall_limit
                    ));
  if (stall < int'(stall_limit) || stall > int'(stall_limit) + 16) begin
    blh_top_log::error($sformatf(
                       "a record that cannot enter the log stalled the slice %0d cycles, limit %0d",
                       stall,
                       stall_limit
                       ));
  end

  // Drain the log: the sixteen fill records, none of the dropped ones
  diag_log.delete();
  diag_empty_log();
  diag_compare("fill records after the drops", 1, diag_log, fill.model.records, 16);
  diag_compare("dropped records", 2, diag_log, drop.model.records, 0);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.entries after the drain", entries, 0);
  blh_top_log::check("FAILLOG_STATUS.dropped after the drain", dropped, drops_seen);

  // Run the dropping run again into an empty log; RESULT must not change
  diag_log.delete();
  diag_arm(drop);
  env.sm.request(2);
  diag_wait_end(drop, MODEL_FAIL);
  diag_check_end(drop, MODEL_FAIL, 0);
  env.apb.read(blh_top_regs::window(2, blh_top_regs::RESULT), word);
  blh_top_log::check("RESULT with room in the log against RESULT with drops", word, drop_result);
  diag_empty_log();
  diag_compare("records with room in the log", 2, diag_log, drop.model.records,
               drop.model.records.size());
  diag_check_irq(32'h5, 32'h1D, "IRQ_STATUS without drops");

  // Rerun forty patterns into the log and drain it slowly once full. The
  // records must outnumber the log and the slice's record queue together.
  blh_top_log::info($sformatf(
                    "slow drain: a rerun of forty patterns, one pop per %0d cycles", pop_gap));
  rerun = generic_run(1, 2, 1, 1, 4, 0);
  rerun.entries[0].patterns = 40;
  rerun.cfg.diag_en = 1'b1;
  rerun.defect_enable = 1;
  rerun.defect_chain = 5;
  rerun.defect_position = 2;
  rerun.defect_window = 6;
  diag_program(rerun);
  diag_expect_bitmap(rerun, 16'b1);
  blh_top_log::check("model records of the forty-pattern rerun", rerun.model.records.size(), 41);
  diag_log.delete();
  diag_arm(rerun);
  env.sm.request(1);
  diag_wait_entries(16, 20000);
  env.wait_cycles(pop_gap);
  diag_pop_gap = pop_gap;
  diag_pop_enable = 1;
  diag_wait_end(rerun, MODEL_FAIL);
  for (int unsigned waited = 0; waited < 1200 && diag_log.size() < 41; waited++) begin
    env.wait_cycles(10);
  end
  diag_pop_enable = 0;
  env.wait_cycles(pop_gap + 40);
  diag_compare("slowly drained rerun", 1, diag_log, rerun.model.records, 41);
  diag_check_end(rerun, MODEL_FAIL, 0);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.dropped after the slow drain", dropped, drops_seen);
  diag_check_irq(32'h5, 32'h1D, "IRQ_STATUS after the slow drain, no drop");
  blh_top_log::info($sformatf("slow drain: longest rerun wait %0d cycles", diag_rerun_max[1]));
  if (diag_rerun_max[1] < int'(pop_gap) / 2) begin
    blh_top_log::error("the rerun never waited for the log, so the case was not exercised");
  end

  // Let the same rerun reach the rerun limit with the log held full
  blh_top_log::info($sformatf("rerun limit: %0d cycles, log not drained", rerun_limit));
  env.apb.write(blh_top_regs::RERUN_LIMIT, rerun_limit);
  diag_log.delete();
  diag_arm(rerun);
  env.sm.request(1);
  for (int unsigned waited = 0; waited < 20000 && diag_first_rerun[1] == 0; waited++) begin
    env.wait_cycles(1);
  end

  // The cut rerun may end in mid-load, so the load-length checks stop here
  env.part_vif.cfg_stop[1] = 1'b1;
  diag_wait_end(rerun, MODEL_FAIL, 0, 20000);
  env.part_vif.cfg_stop[1] = 1'b0;
  if (diag_first_rerun[1] == 0 || diag_reset_rise[1] < diag_first_rerun[1]) begin
    blh_top_log::error("rerun limit: no rerun shift before the exit");
  end else begin
    longint unsigned span = diag_reset_rise[1] - diag_first_rerun[1];
    blh_top_log::info($sformatf(
                      "rerun limit: reset_req %0d cycles after the first rerun shift", span));
    if (span + 100 < rerun_limit || span > rerun_limit + 64) begin
      blh_top_log::error(
          $sformatf("rerun limit %0d: exit %0d cycles after the rerun started", rerun_limit, span));
    end
  end
  if (env.scoreboard.stop(1) >= rerun.model.shifts.size()) begin
    blh_top_log::error("rerun limit: the rerun ran to its end");
  end
  diag_check_end(rerun, MODEL_FAIL, 1);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.entries at the rerun limit", entries, 16);
  blh_top_log::check("FAILLOG_STATUS.dropped at the rerun limit", dropped, drops_seen);
  diag_check_irq(32'h11, 32'h19, "IRQ_STATUS.rerun_overflow at the rerun limit");
  diag_empty_log();
  diag_compare("records of the rerun cut at its limit", 1, diag_log, rerun.model.records, 16);
  env.wait_cycles(200);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.entries after the rerun limit", entries, 0);
  env.apb.write(blh_top_regs::RERUN_LIMIT, 32'hFF_FFFF);

  // Abort the same rerun while it waits for the full log
  blh_top_log::info("abort: the rerun waits for a full log, then sm_abort");
  diag_log.delete();
  diag_arm(rerun);
  env.sm.request(1);
  diag_wait_entries(16, 20000);
  env.wait_cycles(300);
  env.part_vif.cfg_stop[1] = 1'b1;
  env.scoreboard.note_abort(1);
  env.sm.abort(1);
  diag_wait_end(rerun, MODEL_ABORTED, 0, 20000);
  env.part_vif.cfg_stop[1] = 1'b0;
  diag_check_end(rerun, MODEL_ABORTED, 0, 0);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.entries after the abort", entries, 16);
  blh_top_log::check("FAILLOG_STATUS.dropped after the abort", dropped, drops_seen);
  diag_empty_log();
  env.wait_cycles(300);
  diag_empty_log();
  diag_compare("records of the rerun aborted while waiting", 1, diag_log, rerun.model.records, 16);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.entries once drained after the abort", entries, 0);
  diag_check_irq(32'h1, 32'h19, "IRQ_STATUS after the abort, no drop or overflow");
  diag_stop_threads();
  env.check_counters();
endtask

// Concurrent failing runs: one rerun at a time, records in order per slice,
// round-robin into the log and one fault report per failing run (DR-08)
task diag_multi();
  blh_top_run runs[PARTS];
  blh_top_run fill;
  bit [PARTS-1:0] requests;
  int unsigned entries;
  int unsigned dropped;
  int unsigned expected_reruns;
  int unsigned multi_intervals = (PARTS > 4) ? 6 : 16;
  env.part_vif.sample_select = 1'b0;
  env.apb.max_idle = 0;
  program_globals();
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::LOG_STALL_LIMIT, 32'hFFFF);
  diag_start_threads(1, 0);

  // Hold fault_ready low for stretches throughout
  diag_toggling = 1;
  diag_toggler_running = 1;
  fork
    begin
      while (diag_toggling) begin
        env.sm.ready_percent = 0;
        env.wait_cycles(300 + $urandom % 900);
        env.sm.ready_percent = 100;
        env.wait_cycles(20 + $urandom % 60);
      end
      diag_toggler_running = 0;
    end
  join_none

  // Two partitions with two failing intervals each, started in one cycle
  blh_top_log::info("two partitions failing together, every failing interval rerun");
  requests = '0;
  expected_reruns = 0;
  for (int unsigned p = 1; p <= 2; p++) begin
    runs[p] = diag_failing_run(p, 3, 2, 3, 4, (p == 1) ? 16'b011 : 16'b110);
    diag_program(runs[p]);
    diag_expect_bitmap(runs[p], (p == 1) ? 16'b011 : 16'b110);
    expected_reruns += runs[p].model.rerun_intervals.size();
    diag_arm(runs[p]);
    requests[p] = 1'b1;
  end
  diag_request(requests);
  for (int unsigned p = 1; p <= 2; p++) diag_wait_end(runs[p], MODEL_FAIL);
  for (
      int unsigned waited = 0;
      waited < 400 && diag_log.size() < runs[1].model.records.size() + runs[2].model.records.size();
      waited++
  ) begin
    env.wait_cycles(10);
  end
  for (int unsigned p = 1; p <= 2; p++) begin
    diag_compare("two partitions", p, diag_log, runs[p].model.records,
                 runs[p].model.records.size());
    diag_check_end(runs[p], MODEL_FAIL, 0);
  end
  diag_check_reruns(expected_reruns);
  diag_check_no_reports("two partitions");

  // Every partition fails all sixteen intervals; once the log is full, pop slowly
  blh_top_log::info(
      $sformatf(
      "every partition failing %0d intervals into a full log, popped slowly", multi_intervals));
  diag_pop_enable = 0;
  diag_log.delete();
  diag_reruns.delete();

  // Fill the log first, so that every slice waits from its first record on
  fill = generic_run(1, 16, 1, 1, 3, 0);
  fill.golden_flip = 16'hFFFF;
  diag_program(fill);
  diag_arm(fill);
  env.sm.request(1);
  diag_wait_end(fill, MODEL_FAIL);
  diag_check_end(fill, MODEL_FAIL, 0);
  diag_wait_entries(16, 2000);
  requests = '0;
  expected_reruns = 0;
  for (int unsigned p = 0; p < PARTS; p++) begin
    runs[p] = generic_run(p, multi_intervals, 1, 1, 3, 0);
    runs[p].golden_flip = 16'hFFFF;
    runs[p].cfg.diag_en = 1'b1;
    runs[p].cfg.diag_first_only = 1'b1;
    diag_program(runs[p]);
    diag_expect_bitmap(runs[p], 16'((1 << multi_intervals) - 1));
    expected_reruns += runs[p].model.rerun_intervals.size();
    diag_arm(runs[p]);
    requests[p] = 1'b1;
  end
  diag_request(requests);

  // Start popping once every slice has reached its first record
  for (int unsigned waited = 0; waited < 20000; waited++) begin
    bit all_started = 1;
    for (int unsigned p = 0; p < PARTS; p++) if (diag_shift_count[p] == 0) all_started = 0;
    if (all_started) break;
    env.wait_cycles(1);
  end
  env.wait_cycles(300);
  diag_pop_gap = 40;
  diag_pop_enable = 1;
  for (int unsigned p = 0; p < PARTS; p++) diag_wait_end(runs[p], MODEL_FAIL, 1, 800000);
  for (
      int unsigned waited = 0;
      waited < 2000 && diag_log.size() < 16 + PARTS * (multi_intervals + 1);
      waited++
  ) begin
    env.wait_cycles(10);
  end
  diag_pop_gap = 0;
  for (int unsigned p = 0; p < PARTS; p++) begin
    blh_model_record_t expected[$] = runs[p].model.records;
    if (p == 1) expected = {fill.model.records, expected};
    diag_compare("every partition", p, diag_log, expected, expected.size());
    diag_check_end(runs[p], MODEL_FAIL, 0);
  end
  diag_check_reruns(expected_reruns);
  diag_check_round_robin(multi_intervals, 16);
  diag_check_no_reports("every partition");
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.dropped with the stall limit at FFFFh", dropped, 0);

  // DR-08: fault_ready low over repeated failing runs of one partition
  // Wait for the toggling thread to leave, because its last stretch can
  // outlast a fixed wait and raise ready inside the next step
  diag_toggling = 0;
  wait (!diag_toggler_running);
  env.wait_cycles(1000);
  diag_repeat_reports();
  diag_stop_threads();
  env.check_counters();
endtask

// Raise sm_test_req of several partitions in one cycle
task diag_request(bit [PARTS-1:0] requests);
  @(negedge env.sm.vif.clk);
  env.sm.vif.test_req = env.sm.vif.test_req | requests;
  @(negedge env.sm.vif.clk);
  env.sm.vif.test_req = env.sm.vif.test_req & ~requests;
endtask

// Records that entered a full log rotate over the waiting slices
function void diag_check_round_robin(int unsigned intervals, int unsigned first);
  int unsigned interval_count[PARTS];
  int last_position[PARTS];
  int unsigned checked = 0;
  int unsigned start = first + PARTS;
  foreach (interval_count[p]) begin
    interval_count[p] = 0;
    last_position[p]  = -1;
  end

  // Check until the first slice has sent its last interval record
  foreach (diag_log[i]) begin
    int unsigned p = diag_log[i].partition;
    bit finished = 0;
    if (p >= PARTS || i < first) continue;
    if (diag_log[i].kind == 0) interval_count[p]++;
    foreach (interval_count[q]) if (interval_count[q] >= intervals) finished = 1;
    if (i >= start && last_position[p] >= 0 && int'(i) - last_position[p] < int'(PARTS)) begin
      blh_top_log::error($sformatf(
                         "fail log position %0d: partition %0d again after %0d records, %0d slices waiting",
                         i,
                         p,
                         int'(i) - last_position[p],
                         PARTS
                         ));
    end
    if (i >= start) checked++;
    last_position[p] = i;
    if (finished) break;
  end
  begin
    string order = "";
    foreach (diag_log[i]) order = {order, $sformatf("%0h", diag_log[i].partition)};
    blh_top_log::info($sformatf("round-robin: partitions in log order %s", order));
  end
  blh_top_log::info($sformatf("round-robin: %0d records checked after the log filled", checked));
  if (checked < PARTS) blh_top_log::error("round-robin: too few records entered a full log");
endfunction

// DR-08: two failing runs of one partition and one of another while the
// reports wait; the second run starts only after the first report is taken
task diag_repeat_reports();
  blh_top_run first;
  blh_top_run other;
  blh_top_report_t report;
  bit [31:0] word;
  bit seen;
  int unsigned reports_one = 0;
  blh_top_log::info("DR-08: fault_ready held low over repeated failing runs");
  env.sm.ready_percent = 0;
  first = generic_run(1, 1, 1, 1, 3, 0);
  first.golden_flip = 16'h1;
  diag_program(first);
  other = generic_run(2, 1, 1, 1, 3, 0);
  other.golden_flip = 16'h1;
  diag_program(other);

  // First failing runs of both partitions, reports left waiting
  diag_arm(first);
  diag_arm(other);
  diag_request('b110);
  diag_wait_end(first, MODEL_FAIL);
  diag_wait_end(other, MODEL_FAIL);
  env.wait_cycles(50);
  if (!env.sm.vif.fault_valid) blh_top_log::error("DR-08: no fault report waiting");

  // Request partition 1 again; it must stay unadmitted while its report waits
  diag_arm(first);
  env.sm.request(1);
  for (int unsigned i = 0; i < 600; i++) begin
    env.wait_cycles(1);
    if (env.part_vif.quiesce_req[1]) begin
      blh_top_log::error("DR-08: partition 1 admitted again before its report was taken");
      break;
    end
  end
  env.apb.read(blh_top_regs::PENDING, word);
  blh_top_log::check("DR-08: PENDING bit of partition 1", word[1], 1);
  env.apb.read(blh_top_regs::RUNNING, word);
  blh_top_log::check("DR-08: RUNNING bit of partition 1", word[1], 0);
  if (env.sm.reports.size() != 0) blh_top_log::error("DR-08: report taken with ready low");

  // Release ready; the second run follows and reports too
  env.sm.ready_percent = 50;
  diag_wait_end(first, MODEL_FAIL);
  env.wait_cycles(600);
  while (env.sm.take_report(
      1, report
  )) begin
    reports_one++;
    blh_top_log::check("DR-08: partition 1 fault code", report.code, MODEL_FAIL);
  end
  blh_top_log::check("DR-08: reports of partition 1", reports_one, 2);
  env.wait_report(2, 10, report, seen);
  if (!seen) blh_top_log::error("DR-08: no report of partition 2");
  if (env.sm.take_report(2, report)) blh_top_log::error("DR-08: partition 2 reported twice");
  if (env.sm.reports.size() != 0) blh_top_log::error("DR-08: reports left over");
  diag_empty_log();
endtask

// DR-09: every slice in short intervals while another partition is admitted
task dr09_boundaries();
  blh_top_run runs[PARTS];
  blh_top_run again;
  bit [PARTS-1:0] requests;
  int unsigned dr09_intervals = (PARTS > 4) ? 10 : 16;
  int total_over = 0;
  env.part_vif.sample_select = 1'b0;
  env.apb.max_idle = 0;
  program_globals();

  // Bound on a prefetch, as the invariant checker takes it
  diag_prefetch_bound   = int'(blh_top_run::prefetch_bound());
  diag_check_boundaries = 1;
  blh_top_log::info($sformatf(
                    "prefetch bound %0d cycles: %0d cycles of fabric both ways, %0d slices, one %0d-entry snapshot, 3 cycles of table read",
                    diag_prefetch_bound,
                    blh_pkg::FABRIC_ROUND_TRIP - 2,
                    PARTS,
                    blh_pkg::MAX_INTERVALS
                    ));
  diag_start_threads(1, 0);

  // Short intervals of one or two patterns in every slice but partition 0
  requests = '0;
  for (int unsigned p = 1; p < PARTS; p++) begin
    runs[p] = generic_run(p, dr09_intervals, 1, 2, 20, 0);
    diag_program(runs[p]);
    diag_arm(runs[p]);
    requests[p] = 1'b1;
  end

  // Partition 0 runs short tables over and over, one snapshot per admission
  again = generic_run(0, 16, 1, 1, 2, 0);
  diag_program(again);
  diag_cycling = 1;
  diag_cycling_done = 0;
  diag_admissions = 0;
  fork
    begin
      while (diag_cycling) begin
        diag_arm(again, diag_admissions > 0);
        env.sm.request(0);
        diag_wait_end(again, MODEL_PASS);
        diag_admissions++;
      end
      diag_cycling_done = 1;
    end
  join_none
  diag_request(requests);
  for (int unsigned p = 1; p < PARTS; p++) diag_wait_end(runs[p], MODEL_PASS, 1, 800000);
  diag_cycling = 0;
  wait (diag_cycling_done);
  env.wait_cycles(100);
  env.wait_cycles(200);
  for (int unsigned p = 1; p < PARTS; p++) diag_check_end(runs[p], MODEL_PASS, 0, 1, 0);
  total_over += dr09_table("one or two patterns of length 20, partition 0 readmitted");
  if (diag_admissions < 2) begin
    blh_top_log::error("partition 0 was admitted fewer than twice during the runs");
  end

  // Loads of one shift with no dead time, below the 3(L-1)S + 4g >= 11 rule
  requests = '0;
  for (int unsigned p = 0; p < PARTS; p++) begin
    runs[p] = generic_run(p, 3, 24, 24, 1, 0);
    runs[p].cfg.divider = 1;
    runs[p].cfg.dead_pre = 0;
    runs[p].cfg.dead_post = 0;
    for (int unsigned d = 0; d < DOMAINS; d++) runs[p].cfg.stagger[d] = 0;
    diag_program(runs[p]);
    diag_arm(runs[p]);
    requests[p] = 1'b1;
  end
  diag_request(requests);
  for (int unsigned p = 0; p < PARTS; p++) diag_wait_end(runs[p], MODEL_PASS, 1, 800000);
  env.wait_cycles(200);
  for (int unsigned p = 0; p < PARTS; p++) diag_check_end(runs[p], MODEL_PASS, 0, 1, 0);
  total_over += dr09_table("24 patterns of length 1, divider 1, no dead time or stagger");
  $display("DR09 %s build: %0d boundaries above the allowed loss", BUILD_NAME, total_over);
  if (env.sm.reports.size() != 0) blh_top_log::error("fault reports from passing runs");
  diag_check_boundaries = 0;
  diag_stop_threads();
  env.check_counters();
endtask

// Print the boundary losses of every slice; return the boundaries above the limit
function int dr09_table(string what);
  int over = 0;
  $display("DR09 %s build, %s", BUILD_NAME, what);
  $display(
      "DR09 part  L  S gap interval_min boundaries bounded bounded_max lost_max lost_total over inner_max");
  for (int unsigned p = 0; p < PARTS; p++) begin
    blh_run_config cfg = diag_watch[p].cfg;
    $display("DR09 %4d %2d %2d %3d %12d %10d %7d %11d %8d %10d %4d %9d", p, cfg.chain_length,
             cfg.divider, diag_gap_normal[p], diag_interval_min[p], diag_boundaries[p],
             diag_bounded[p], diag_bounded_max[p], diag_boundary_max[p], diag_boundary_sum[p],
             diag_boundary_over[p], diag_inner_max[p]);
    over += diag_boundary_over[p];
    if (diag_inner_max[p] != 0) begin
      blh_top_log::error($sformatf(
                         "partition %0d: a pattern boundary inside an interval lost %0d cycles",
                         p,
                         diag_inner_max[p]
                         ));
    end
  end
  return over;
endfunction
