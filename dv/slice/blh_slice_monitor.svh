// Partition-side monitor and scoreboard

// Follows the partition ports every cycle. Checks every load shift and every
// capture window against the reference model of the running configuration,
// and records port events for the tests' measurements.
class blh_slice_monitor;
  virtual blh_slice_if vif;

  // Expected run
  blh_slice_run run;
  bit active;
  int unsigned shift_index;
  int unsigned window_index;
  int unsigned shift_errors;
  int unsigned window_errors;
  bit [7:0] window_tp_en[$];
  blh_chain_bits_t unloads[$];
  bit in_window;

  // Port events of the current run
  longint quiesce_rise;
  longint quiesce_fall;
  longint ack_rise;
  longint ack_fall;
  longint clamp_rise;
  longint clamp_fall;
  longint scan_rise;
  longint scan_fall;
  longint reset_rise;
  longint reset_fall;
  longint done_rise;
  longint done_fall;
  longint last_shift;
  longint last_capture;
  longint first_capture;
  longint first_capture_of_window;
  int unsigned shifts;
  int unsigned captures;
  int unsigned windows;

  // Exit seen at the scan cells: cycles from the port's scan_en fall to the
  // reset_req rise, and the scan cells' scan_en in the cycle before that rise
  longint exit_gap;
  logic cells_before_reset;
  logic last_cell_scan_en;

  // Abort measurement. A pulse whose window starts this many cycles after the
  // abort reached the slice counts as a new pulse.
  localparam int unsigned ABORT_REACTION = 4;
  bit abort_watch;
  longint abort_from;
  longint abort_reached;
  int unsigned pulses_after_abort;
  bit abort_check_pulses;
  // Clocks stopped for scan entry since the last quiesce request
  bit entry_drop_seen;

  // Freeze check
  longint freeze_start;
  bit frozen_out_of_service;
  blh_part_ctrl_t frozen;
  int unsigned freeze_errors;

  // Previous cycle
  blh_part_ctrl_t last_ctrl;
  logic last_reset_done;
  logic last_ack;
  logic last_guard_freeze;

  // Cycle range printed for debugging, from +TRACE_FROM and +TRACE_TO
  longint trace_from;
  longint trace_to;

  function new(virtual blh_slice_if vif);
    this.vif = vif;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = -1;
    active = 0;
    abort_watch = 0;
    freeze_errors = 0;
    last_ctrl = PART_CTRL_MISSION;
    last_reset_done = 0;
    last_ack = 0;
    last_guard_freeze = 0;
    clear_events();
  endfunction

  function void clear_events();
    quiesce_rise = -1;
    quiesce_fall = -1;
    ack_rise = -1;
    ack_fall = -1;
    clamp_rise = -1;
    clamp_fall = -1;
    scan_rise = -1;
    scan_fall = -1;
    reset_rise = -1;
    exit_gap = -1;
    cells_before_reset = 1'b0;
    reset_fall = -1;
    done_rise = -1;
    done_fall = -1;
    last_shift = -1;
    last_capture = -1;
    first_capture = -1;
    shifts = 0;
    captures = 0;
    windows = 0;
  endfunction

  // Start checking a run against its model
  function void expect_run(blh_slice_run run);
    int unsigned length;
    this.run = run;
    active = 1;
    shift_index = 0;
    window_index = 0;
    shift_errors = 0;
    window_errors = 0;
    in_window = 0;
    window_tp_en.delete();
    unloads.delete();
    length = run.cfg.chain_length;
    foreach (run.model.shifts[i]) begin
      if (run.model.shifts[i].shift == length - 1 &&
          (run.model.shifts[i].pass == PASS_NORMAL || run.model.shifts[i].pass == PASS_RERUN)) begin
        window_tp_en.push_back(run.model.shifts[i].tp_en);
      end
    end
    clear_events();
  endfunction

  function void stop();
    active = 0;
  endfunction

  // Current port controls
  function blh_part_ctrl_t port_ctrl();
    blh_part_ctrl_t value;
    value.scan_en = vif.scan_en;
    value.tp_en = vif.tp_en;
    value.cg_en = vif.cg_en;
    value.clamp = vif.clamp;
    value.reset_req = vif.reset_req;
    value.quiesce_req = vif.quiesce_req;
    return value;
  endfunction

  // Sample the partition ports of this cycle
  function void tick(longint now);
    blh_part_ctrl_t ctrl;
    ctrl = port_ctrl();
    if (now >= trace_from && now <= trace_to) begin
      $display(
          "[%0d] edge %b cg_en %b strobe %b scan_en %b tp_en %h clamp %b rst %b/%b q %b/%b in %h out %h busy %b stop %b frozen %b core %b",
          now, vif.domain_edge, ctrl.cg_en, vif.edge_strobe, ctrl.scan_en, ctrl.tp_en, ctrl.clamp,
          ctrl.reset_req, vif.reset_done, ctrl.quiesce_req, vif.quiesce_ack, vif.scan_in,
          vif.scan_out, vif.up.status.busy, vif.up.status.stopped, vif.guard_frozen, vif.rst_n);
    end

    // Record the edges of the handshake and control signals
    if (ctrl.quiesce_req && !last_ctrl.quiesce_req) begin
      quiesce_rise = now;
      entry_drop_seen = 0;
    end
    if (ctrl.clamp && ctrl.cg_en == '0) entry_drop_seen = 1;
    if (!ctrl.quiesce_req && last_ctrl.quiesce_req) quiesce_fall = now;
    if (vif.quiesce_ack && !last_ack) ack_rise = now;
    if (!vif.quiesce_ack && last_ack) ack_fall = now;
    if (ctrl.clamp && !last_ctrl.clamp) clamp_rise = now;
    if (!ctrl.clamp && last_ctrl.clamp) clamp_fall = now;
    if (ctrl.scan_en && !last_ctrl.scan_en && scan_rise < 0) scan_rise = now;
    if (!ctrl.scan_en && last_ctrl.scan_en) scan_fall = now;
    if (ctrl.reset_req && !last_ctrl.reset_req) begin
      reset_rise = now;
      exit_gap = (scan_fall >= 0) ? now - scan_fall : -1;
      cells_before_reset = last_cell_scan_en;
    end
    if (!ctrl.reset_req && last_ctrl.reset_req) reset_fall = now;
    if (vif.reset_done && !last_reset_done) done_rise = now;
    if (!vif.reset_done && last_reset_done) done_fall = now;

    // Check each shift pulse against the model
    if (vif.shift_pulse) begin
      shifts++;
      last_shift = now;
      in_window  = 0;
      if (active) check_shift(now);
    end

    // Check the test points of each capture window
    if (vif.capture_edge) begin
      captures++;
      if (first_capture < 0) first_capture = now;
      last_capture = now;
      if (!in_window) begin
        in_window = 1;
        windows++;
        first_capture_of_window = now;
        if (active) window_index++;
      end
      if (active) check_window(now);
    end

    // Measure the abort path
    if (abort_watch && now >= abort_from) begin
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        longint window_start;
        window_start = now - (longint'(1) << vif.ratio[d]) + 1;
        // Mission clocks that run until the aligned scan-entry drop are not scan pulses
        if (abort_check_pulses && vif.edge_strobe[d] && ctrl.clamp && !ctrl.reset_req &&
            entry_drop_seen && abort_reached < 0 &&
            window_start >= abort_from + ABORT_REACTION) begin
          pulses_after_abort++;
          if (pulses_after_abort <= 2) begin
            blh_slice_log::error($sformatf(
                                 "domain %0d pulse in cycle %0d, window from cycle %0d, after the abort in cycle %0d",
                                 d,
                                 now,
                                 window_start,
                                 abort_from
                                 ));
          end
        end
      end
      if (abort_reached < 0) begin
        if ((!ctrl.quiesce_req && ctrl == PART_CTRL_MISSION) ||
            (ctrl.clamp && ctrl.reset_req && !ctrl.scan_en && ctrl.tp_en == '0)) begin
          abort_reached = now;
        end
      end
    end

    // Check that the outputs hold while frozen
    check_freeze(now, ctrl);

    last_ctrl = ctrl;
    last_reset_done = vif.reset_done;
    last_cell_scan_en = vif.cell_scan_en;
    last_ack = vif.quiesce_ack;
    last_guard_freeze = vif.guard_frozen;
  endfunction

  protected function void check_shift(longint now);
    blh_model_shift_t expected;
    if (shift_index >= run.model.shifts.size()) begin
      shift_errors++;
      blh_slice_log::error(
          $sformatf(
          "shift pulse %0d beyond the %0d shifts of the run", shift_index, run.model.shifts.size()
          ));
      shift_index++;
      return;
    end
    expected = run.model.shifts[shift_index];
    unloads.push_back(vif.scan_out);
    if ($test$plusargs("SHIFT_DUMP")) begin
      $display("SHIFT %0d %0d %0d %0d %h %h %h", shift_index, expected.pass, expected.interval,
               expected.shift, vif.scan_in, expected.scan_in, vif.scan_out);
    end
    if (vif.scan_in != expected.scan_in) begin
      shift_errors++;
      if (shift_errors <= 4) begin
        blh_slice_log::error($sformatf(
                             "scan_in at shift %0d (pass %0d interval %0d pattern %0d shift %0d): %h, expected %h",
                             shift_index,
                             expected.pass,
                             expected.interval,
                             expected.pattern,
                             expected.shift,
                             vif.scan_in,
                             expected.scan_in
                             ));
      end
    end
    shift_index++;
  endfunction

  protected function void check_window(longint now);
    if (window_index == 0 || window_index > window_tp_en.size()) begin
      window_errors++;
      if (window_errors <= 4) begin
        blh_slice_log::error($sformatf(
                             "capture pulse in window %0d, the run has %0d windows",
                             window_index,
                             window_tp_en.size()
                             ));
      end
      return;
    end
    if (vif.tp_en != window_tp_en[window_index-1]) begin
      window_errors++;
      if (window_errors <= 4) begin
        blh_slice_log::error($sformatf(
                             "tp_en %h in capture window %0d, expected %h",
                             vif.tp_en,
                             window_index - 1,
                             window_tp_en[window_index-1]
                             ));
      end
    end
  endfunction

  // Start watching for the abort outcome from the cycle the abort was driven
  function void watch_abort(longint from, bit check_pulses);
    abort_watch = 1;
    abort_check_pulses = check_pulses;
    abort_from = from;
    abort_reached = -1;
    pulses_after_abort = 0;
  endfunction

  protected function void check_freeze(longint now, blh_part_ctrl_t ctrl);
    if (vif.guard_frozen && !last_guard_freeze) begin
      freeze_start = now;
      frozen = ctrl;
    end
    if (!vif.guard_frozen) return;
    if (now == freeze_start + 1) frozen_out_of_service = vif.up.status.out_of_service;
    if (now <= freeze_start) return;
    if (ctrl.scan_en != frozen.scan_en || ctrl.tp_en != frozen.tp_en ||
        ctrl.clamp != frozen.clamp || ctrl.reset_req != frozen.reset_req ||
        ctrl.quiesce_req != frozen.quiesce_req) begin
      freeze_errors++;
      if (freeze_errors <= 4) begin
        blh_slice_log::error($sformatf("output changed while frozen: %p, frozen %p", ctrl, frozen));
      end
    end

    // Clocks stay off while the clamp is high. An out-of-service partition
    // whose clamp fell in the release keeps every clock on.
    if (now >= freeze_start + 2) begin
      if (!frozen_out_of_service ? (ctrl.cg_en != frozen.cg_en) :
          (ctrl.cg_en != {NUM_DOMAINS{!frozen.clamp}})) begin
        freeze_errors++;
        if (freeze_errors <= 4) begin
          blh_slice_log::error(
              $sformatf(
              "cg_en %b while frozen, out of service %0b", ctrl.cg_en, frozen_out_of_service));
        end
      end
    end
  endfunction

  // Signatures of the normal pass computed from the scan_out bits seen at the
  // partition, through the model's compactor and MISR
  function void observed_signatures(ref bit [63:0] signature[MAX_INTERVALS]);
    blh_compactor_model compactor;
    blh_misr_model misr;
    int unsigned length;
    int unsigned patterns;
    int unsigned interval;
    int unsigned pattern;
    compactor = new();
    misr = new();
    misr.clear();
    length = run.cfg.chain_length;
    foreach (signature[k]) signature[k] = '0;
    interval = 0;
    pattern  = 0;
    for (int unsigned i = length; i < unloads.size() && i < run.model.shifts.size(); i++) begin
      blh_model_shift_t item;
      item = run.model.shifts[i];
      if (item.pass != PASS_NORMAL && item.pass != PASS_FLUSH) break;
      misr.step(compactor.compact(unloads[i], run.cfg.chain_mask));
      if (item.shift == length - 1) begin
        pattern++;
        if (pattern == run.entries[interval].patterns) begin
          signature[interval] = misr.state;
          misr.clear();
          interval++;
          pattern = 0;
        end
      end
    end
  endfunction

  // Check a run whose X sources make the outcome depend on the values they took
  function void check_observed(blh_slice_done_t done, blh_fail_record_t records[$]);
    bit [63:0] signature[MAX_INTERVALS];
    bit [MAX_INTERVALS-1:0] bitmap;
    int unsigned count;
    observed_signatures(signature);
    bitmap = '0;
    count  = 0;
    for (int unsigned k = 0; k < run.cfg.intervals; k++) begin
      bit [63:0] known;
      known = ~run.model.signature_unknown[k];
      if (((signature[k] ^ run.model.signature[k]) & known) != '0) begin
        blh_slice_log::error($sformatf(
                             "interval %0d: signature of the seen responses %h differs from the model %h on known bits",
                             k,
                             signature[k],
                             run.model.signature[k]
                             ));
      end
      if (signature[k] != run.entries[k].golden) begin
        bitmap[k] = 1'b1;
        if (count < records.size()) begin
          if (records[count].kind != RECORD_INTERVAL || records[count].interval != INTERVAL_W'(k) ||
              records[count].expected != run.entries[k].golden ||
              records[count].actual != signature[k]) begin
            blh_slice_log::error($sformatf(
                                 "record %0d: interval %0d actual %h, seen responses give interval %0d actual %h",
                                 count,
                                 records[count].interval,
                                 records[count].actual,
                                 k,
                                 signature[k]
                                 ));
          end
        end
        count++;
      end
    end
    if (records.size() != count) begin
      blh_slice_log::error($sformatf(
                           "%0d fail records, the seen responses give %0d", records.size(), count));
    end
    if (done.fail_bitmap != bitmap) begin
      blh_slice_log::error(
          $sformatf(
          "failing-interval bitmap %h, the seen responses give %h", done.fail_bitmap, bitmap));
    end
    if (done.result != (bitmap != 0 ? RESULT_FAIL : RESULT_PASS)) begin
      blh_slice_log::error($sformatf(
                           "result %s with failing intervals %h", done.result.name(), bitmap));
    end
  endfunction

  // Compare the end of a completed run with the model
  function void check_complete(blh_slice_done_t done, blh_fail_record_t records[$],
                               blh_ate_word_t ate_words[$]);
    blh_run_model model;
    model = run.model;

    // Take the outcome of a run with X sources from the responses seen
    if (!run.cfg.ate_mode && run.x_chains != '0) begin
      if (run.cfg.diag_en) blh_slice_log::error("X-source runs are checked without diagnosis");
      check_observed(done, records);
      if (shift_index != model.shifts.size()) begin
        blh_slice_log::error($sformatf(
                             "%0d shift pulses, expected %0d", shift_index, model.shifts.size()));
      end
      return;
    end

    // Check that the partition responded as the model expects
    if (!run.cfg.ate_mode) begin
      bit [63:0] signature[MAX_INTERVALS];
      observed_signatures(signature);
      for (int unsigned k = 0; k < run.cfg.intervals; k++) begin
        if (signature[k] != model.signature[k]) begin
          blh_slice_log::error($sformatf(
                               "interval %0d: signature of the seen responses %h, model %h",
                               k,
                               signature[k],
                               model.signature[k]
                               ));
        end
      end
    end

    if (done.result != blh_result_e'(model.result)) begin
      blh_slice_log::error($sformatf(
                           "result %s, expected %s", done.result.name(), model.result.name()));
    end
    if (!run.cfg.ate_mode && done.fail_bitmap != model.fail_bitmap) begin
      blh_slice_log::error(
          $sformatf("failing-interval bitmap %h, expected %h", done.fail_bitmap, model.fail_bitmap
          ));
    end
    if (done.diag_overflow) blh_slice_log::error("diag overflow set");
    if (shift_index != model.shifts.size()) begin
      blh_slice_log::error($sformatf(
                           "%0d shift pulses, expected %0d", shift_index, model.shifts.size()));
    end
    begin
      int unsigned expected_windows;
      expected_windows = 0;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        if (run.cfg.pulses[d] != 0) expected_windows = window_tp_en.size();
      end
      if (window_index != expected_windows) begin
        blh_slice_log::error($sformatf(
                             "%0d capture windows, expected %0d", window_index, expected_windows));
      end
    end
    check_records(records, model.records.size());
    if (run.cfg.ate_mode) check_ate(ate_words);
  endfunction

  // Compare the records received with the model's, in order
  function void check_records(blh_fail_record_t records[$], int unsigned count);
    blh_run_model model;
    model = run.model;
    if (count > model.records.size()) count = model.records.size();
    if (records.size() != count) begin
      blh_slice_log::error($sformatf("%0d fail records, expected %0d", records.size(), count));
    end
    for (int unsigned i = 0; i < records.size() && i < count; i++) begin
      blh_model_record_t expected;
      blh_fail_record_t seen;
      bit [63:0] known;
      expected = model.records[i];
      seen = records[i];
      known = ~expected.actual_unknown;
      if (seen.kind != blh_record_kind_e'(expected.kind) || seen.partition != PART_W'(run.partition) ||
          seen.interval != INTERVAL_W'(expected.interval) ||
          (expected.kind && seen.pattern != PATTERN_W'(expected.pattern)) ||
          seen.expected != expected.expected ||
          ((seen.actual ^ expected.actual) & known) != '0) begin
        blh_slice_log::error($sformatf(
                             "record %0d: kind %0d partition %0d interval %0d pattern %0d expected %h actual %h; model kind %0d interval %0d pattern %0d expected %h actual %h unknown %h",
                             i,
                             seen.kind,
                             seen.partition,
                             seen.interval,
                             seen.pattern,
                             seen.expected,
                             seen.actual,
                             expected.kind,
                             expected.interval,
                             expected.pattern,
                             expected.expected,
                             expected.actual,
                             expected.actual_unknown
                             ));
      end
    end
  endfunction

  // Count records that differ from the start of the model's list
  function int unsigned records_prefix_check(blh_fail_record_t records[$]);
    int unsigned saved;
    saved = blh_slice_log::errors;
    if (records.size() > run.model.records.size()) return 1;
    check_records(records, records.size());
    return blh_slice_log::errors - saved;
  endfunction

  // Compare the ATE output words with the model's
  function void check_ate(blh_ate_word_t words[$]);
    blh_run_model model;
    int unsigned  wrong;
    model = run.model;
    wrong = 0;
    if (words.size() != model.ate_out.size()) begin
      blh_slice_log::error(
          $sformatf("%0d ATE output words, expected %0d", words.size(), model.ate_out.size()));
    end
    for (int unsigned i = 0; i < words.size() && i < model.ate_out.size(); i++) begin
      if (((words[i] ^ model.ate_out[i].word) & ~model.ate_out[i].unknown) != '0) begin
        wrong++;
        if (wrong <= 4) begin
          blh_slice_log::error($sformatf(
                               "ATE word %0d (pattern %0d shift %0d): %h, expected %h",
                               i,
                               model.ate_out[i].pattern,
                               model.ate_out[i].shift,
                               words[i],
                               model.ate_out[i].word
                               ));
        end
      end
    end
  endfunction
endclass
