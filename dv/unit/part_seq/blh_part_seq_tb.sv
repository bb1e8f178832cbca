// Partition sequencer unit testbench

module blh_part_seq_tb;
  import blh_pkg::*;

  // Abort-to-reset budget at the ports, and what the central units and the
  // fabric use of it before the sequencer sees the abort
  localparam int unsigned ABORT_LIMIT = 64;
  localparam int unsigned ABORT_TRANSIT = 3 + blh_pkg::FABRIC_ROUND_TRIP;
  localparam int unsigned SEQ_ABORT_LIMIT = ABORT_LIMIT - ABORT_TRANSIT;
  localparam int unsigned QUIESCE_LIMIT = 64;
  localparam int unsigned DONE_WAIT = 3000;

  logic clk;
  logic por_n;
  logic warm_rst_n;
  logic guard_freeze;
  logic core_rst_n;
  logic phase_ref;
  logic [1:0] phase_count;
  blh_glb_cfg_t glb_cfg;
  blh_run_cfg_t run_cfg;
  int unsigned se_depth = 0;
  blh_slice_ctrl_t ctrl;
  logic part_quiesce_ack;
  logic part_reset_done;
  blh_guard_state_t guard_seq_state;
  logic seq_scan_start;
  logic seq_scan_abort;
  logic scan_seq_idle;
  blh_slice_done_t scan_seq_done;
  blh_part_ctrl_t scan_seq_ctrl;
  blh_part_ctrl_t seq_guard_ctrl;
  blh_guard_flags_t seq_guard_flags;
  blh_slice_done_t seq_guard_end;
  logic seq_guard_end_sent;
  blh_slice_done_t guard_seq_end;
  blh_seq_status_t seq_status;
  blh_part_ctrl_t part_ctrl;

  int errors = 0;
  int cycle = 0;
  int done_count = 0;
  blh_slice_done_t last_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Mark one cycle in four as the reference cycle, as a 1:4 domain sees it
  initial begin
    phase_count = '0;
    phase_ref   = 1'b0;
  end

  always @(posedge clk) begin
    phase_count <= phase_count + 2'd1;
    phase_ref   <= phase_count == 2'd3;
  end

  blh_reset_ctrl u_reset_ctrl (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (warm_rst_n),
      .guard_freeze(guard_freeze),
      .core_rst_n  (core_rst_n),
      .core_por_n  ()
  );

  // Run configuration with the scan-enable depth under test, every domain 1:1
  always_comb begin
    run_cfg = '0;
    run_cfg.se_depth = SE_DEPTH_W'(se_depth);
  end

  blh_part_seq dut (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .guard_freeze      (guard_freeze),
      .phase_ref         (phase_ref),
      .glb_cfg           (glb_cfg),
      .run_cfg           (run_cfg),
      .ctrl              (ctrl),
      .part_reset_done   (part_reset_done),
      .part_quiesce_ack  (part_quiesce_ack),
      .guard_seq_state   (guard_seq_state),
      .guard_seq_end     (guard_seq_end),
      .seq_scan_start    (seq_scan_start),
      .seq_scan_abort    (seq_scan_abort),
      .scan_seq_idle     (scan_seq_idle),
      .scan_seq_done     (scan_seq_done),
      .scan_seq_ctrl     (scan_seq_ctrl),
      .seq_guard_ctrl    (seq_guard_ctrl),
      .seq_guard_flags   (seq_guard_flags),
      .seq_guard_end     (seq_guard_end),
      .seq_guard_end_sent(seq_guard_end_sent),
      .seq_status        (seq_status)
  );

  blh_part_guard u_guard (
      .clk               (clk),
      .por_n             (por_n),
      .guard_freeze      (guard_freeze),
      .seq_guard_ctrl    (seq_guard_ctrl),
      .seq_guard_flags   (seq_guard_flags),
      .seq_guard_end     (seq_guard_end),
      .seq_guard_end_sent(seq_guard_end_sent),
      .part_ctrl         (part_ctrl),
      .guard_seq_state   (guard_seq_state),
      .guard_seq_end     (guard_seq_end)
  );

  blh_part_seq_tb_partition u_partition (
      .clk             (clk),
      .part_ctrl       (part_ctrl),
      .part_quiesce_ack(part_quiesce_ack),
      .part_reset_done (part_reset_done)
  );

  blh_part_seq_tb_engine u_engine (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .phase_ref     (phase_ref),
      .se_depth      (run_cfg.se_depth),
      .seq_scan_start(seq_scan_start),
      .seq_scan_abort(seq_scan_abort),
      .scan_seq_idle (scan_seq_idle),
      .scan_seq_done (scan_seq_done),
      .scan_seq_ctrl (scan_seq_ctrl)
  );

  // Port history of the current run, in cycles
  typedef struct {
    int quiesce_rise;
    int ack_rise;
    int clamp_rise;
    int clocks_off;
    int scan_rise;
    int scan_last_fall;
    int reset_rise;
    int clocks_on;
    int done_rise;
    int reset_fall;
    int done_fall;
    int clamp_fall;
    int quiesce_fall;
    int ack_fall;
    int end_pulse;
    int cg_at_reset_rise;
  } history_t;

  history_t hist;
  blh_part_ctrl_t prev_ctrl;
  logic prev_ack;
  logic prev_done;
  logic prev_freeze;
  logic prev_phase_ref;
  logic prev_out_of_service;
  blh_part_ctrl_t freeze_ctrl;
  bit ack_seen_in_request;
  int reference_age = 0;
  int cg_changes = 0;
  int cg_restores = 0;
  int reset_rises = 0;
  int deep_settles = 0;
  int settle_needed;

  function automatic void clear_history();
    hist = '{default: -1};
  endfunction

  function automatic void error(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic bit is_mission(input blh_part_ctrl_t value);
    return !value.scan_en && value.tp_en == '0 && value.cg_en == '1 && !value.clamp &&
        !value.reset_req;
  endfunction

  // Watch the ports every cycle
  always @(negedge clk) begin
    cycle++;
    if (por_n) begin
      // Note the first and last change of each port in the run
      if (part_ctrl.quiesce_req && !prev_ctrl.quiesce_req && hist.quiesce_rise < 0)
        hist.quiesce_rise = cycle;
      if (part_quiesce_ack && !prev_ack && part_ctrl.quiesce_req && hist.ack_rise < 0)
        hist.ack_rise = cycle;
      if (part_ctrl.clamp && !prev_ctrl.clamp && hist.clamp_rise < 0) hist.clamp_rise = cycle;
      if (part_ctrl.cg_en == '0 && prev_ctrl.cg_en == '1 && part_ctrl.clamp && hist.clocks_off < 0)
        hist.clocks_off = cycle;
      if (part_ctrl.scan_en && !prev_ctrl.scan_en && hist.scan_rise < 0) hist.scan_rise = cycle;
      if (!part_ctrl.scan_en && prev_ctrl.scan_en) hist.scan_last_fall = cycle;
      if (part_ctrl.reset_req && !prev_ctrl.reset_req) begin
        hist.reset_rise = cycle;
        hist.cg_at_reset_rise = int'(part_ctrl.cg_en);

        // Scan cells see scan_en low before any reset, deepest in recovery
        settle_needed = seq_status.recovering ? SE_DEPTH_MAX + 1 : int'(se_depth) + 1;
        reset_rises++;
        if (settle_needed == SE_DEPTH_MAX + 1) deep_settles++;
        if (hist.scan_last_fall >= 0 && cycle - hist.scan_last_fall < settle_needed)
          error($sformatf(
                "reset_req rose %0d cycles after scan_en fell, at least %0d needed",
                cycle - hist.scan_last_fall,
                settle_needed
                ));
      end
      if (part_ctrl.cg_en == '1 && prev_ctrl.cg_en != '1 && part_ctrl.reset_req)
        hist.clocks_on = cycle;
      if (part_reset_done && !prev_done && part_ctrl.reset_req) hist.done_rise = cycle;
      if (!part_ctrl.reset_req && prev_ctrl.reset_req) hist.reset_fall = cycle;
      if (!part_reset_done && prev_done) hist.done_fall = cycle;
      if (!part_ctrl.clamp && prev_ctrl.clamp) hist.clamp_fall = cycle;
      if (!part_ctrl.quiesce_req && prev_ctrl.quiesce_req) hist.quiesce_fall = cycle;
      if (!part_quiesce_ack && prev_ack) hist.ack_fall = cycle;

      // Keep mission values while in service
      if (!part_ctrl.quiesce_req) ack_seen_in_request = 0;
      else if (part_quiesce_ack) ack_seen_in_request = 1;
      if (!guard_seq_state.flags.out_of_service && !is_mission(part_ctrl))
        error("partition in service without mission values");
      if (!ack_seen_in_request && !is_mission(part_ctrl))
        error("mission values left before the quiesce acknowledge");

      // Hold the outputs while frozen, with clocks off when out of service
      if (guard_freeze && prev_freeze) begin
        if (part_ctrl.clamp != freeze_ctrl.clamp || part_ctrl.reset_req != freeze_ctrl.reset_req ||
            part_ctrl.quiesce_req != freeze_ctrl.quiesce_req ||
            part_ctrl.scan_en != freeze_ctrl.scan_en || part_ctrl.tp_en != freeze_ctrl.tp_en)
          error("partition output moved while frozen");
        if (guard_seq_state.flags.out_of_service && part_ctrl.clamp && part_ctrl.cg_en != '0)
          error("clock enabled on a frozen clamped partition");
        if (!guard_seq_state.flags.out_of_service && part_ctrl.cg_en != freeze_ctrl.cg_en)
          error("clock enable moved on a frozen partition in service");
      end
      if (guard_freeze && !prev_freeze) freeze_ctrl = part_ctrl;

      // Move cg_en only after a reference cycle while out of service. The
      // freeze force of cg_en to 0 is the one exception.
      if (part_ctrl.cg_en != prev_ctrl.cg_en && !prev_freeze &&
          (guard_seq_state.flags.out_of_service || prev_out_of_service)) begin
        cg_changes++;
        if (part_ctrl.cg_en == '1 && part_ctrl.reset_req) cg_restores++;
        if (!prev_phase_ref)
          error($sformatf(
                "cg_en changed from %b to %b after a cycle that is not a reference cycle",
                prev_ctrl.cg_en,
                part_ctrl.cg_en
                ));
      end

      // Collect run ends
      if (seq_status.done.valid) begin
        done_count++;
        last_done = seq_status.done;
        hist.end_pulse = cycle;
      end
    end
    prev_ctrl = part_ctrl;
    prev_ack = part_quiesce_ack;
    prev_done = part_reset_done;
    // The reset controller holds the freeze through power-on reset, so a
    // freeze that outlasts por_n starts when por_n releases
    prev_freeze = guard_freeze && por_n;
    prev_phase_ref = phase_ref;
    prev_out_of_service = guard_seq_state.flags.out_of_service;
    reference_age = phase_ref ? 0 : reference_age + 1;
  end

  // Stimulus helpers
  // Step past the monitors, which sample on the falling edge
  task automatic step(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic default_partition();
    u_partition.quiesce_rise_latency = 5;
    u_partition.quiesce_fall_latency = 4;
    u_partition.reset_rise_latency = 7;
    u_partition.reset_fall_latency = 6;
    u_partition.quiesce_never_rises = 0;
    u_partition.quiesce_never_falls = 0;
    u_partition.reset_never_rises = 0;
    u_partition.reset_never_falls = 0;
    u_partition.quiesce_forced_high = 0;
    u_partition.reset_forced_high = 0;
    u_engine.run_cycles = 40;
    u_engine.window_cycles = 4;
    u_engine.gap_cycles = 2;
    u_engine.scan_en_delay = 2;
    if (slow_engine) begin
      u_engine.window_cycles = 4;
      u_engine.gap_cycles = 1;
      u_engine.scan_en_delay = 6;
    end
  endtask

  // Start from power-on, and return in a cycle that lies the given number
  // of cycles after a reference cycle
  task automatic power_on(input int start_phase = 0);
    if (done_count != 0) error("run end not accounted for");
    @(negedge clk);
    por_n = 1'b0;
    warm_rst_n = 1'b0;
    ctrl = '0;
    glb_cfg = '0;
    glb_cfg.quiesce_timeout = 16'd100;
    glb_cfg.reset_timeout = 16'd100;
    glb_cfg.rerun_limit = '1;
    glb_cfg.log_stall_limit = 16'h0100;
    default_partition();
    u_partition.quiesce_state = 1'b0;
    u_partition.reset_state   = 1'b0;
    step(3);
    por_n = 1'b1;
    warm_rst_n = 1'b1;
    step(8);
    while (reference_age % 4 != start_phase) step();
    clear_history();
    done_count = 0;
  endtask

  task automatic pulse_ctrl(input bit start, input bit abort_run, input bit abort_budget,
                            input bit recover);
    ctrl.start = start;
    ctrl.abort_run = abort_run;
    ctrl.abort_budget = abort_budget;
    ctrl.recover = recover;
    step();
    ctrl = '0;
  endtask

  // Take the next run end, waiting for it if it has not come yet
  task automatic wait_done(output bit seen);
    seen = 0;
    for (int waited = 0; waited < DONE_WAIT && done_count == 0; waited++) begin
      step();
    end
    if (done_count != 0) begin
      seen = 1;
      done_count--;
    end
  endtask

  task automatic expect_result(input string name, input blh_result_e expected);
    bit seen;
    wait_done(seen);
    if (!seen) error($sformatf("%s: no done", name));
    else if (last_done.result != expected)
      error($sformatf("%s: result %s, expected %s", name, last_done.result.name(), expected.name()
            ));
  endtask

  task automatic expect_mission(input string name);
    if (!is_mission(part_ctrl) || part_ctrl.quiesce_req)
      error($sformatf("%s: partition not back in mission mode", name));
    if (guard_seq_state.flags.out_of_service) error($sformatf("%s: still out of service", name));
  endtask

  task automatic check_order(input string name, input int a, input int b, input string what);
    if (a < 0 || b < 0 || a >= b)
      error($sformatf("%s: %s out of order (%0d, %0d)", name, what, a, b));
  endtask

  // Normal run and port order
  task automatic test_normal_run();
    for (int depth = SE_DEPTH_MAX; depth >= 0; depth--) begin
      $display("--- normal run and port order, scan-enable depth %0d", depth);
      se_depth = depth;
      normal_run();
      if (hist.reset_rise - hist.scan_last_fall < depth + 1)
        error($sformatf(
              "normal run: reset_req %0d cycles after scan_en fell at depth %0d",
              hist.reset_rise - hist.scan_last_fall,
              depth
              ));
    end
  endtask

  task automatic normal_run();
    power_on();
    pulse_ctrl(1, 0, 0, 0);
    expect_result("normal run", RESULT_FAIL);
    if (last_done.fail_bitmap != 16'h0012) error("normal run: bitmap not passed on");
    check_order("normal run", hist.quiesce_rise, hist.ack_rise, "quiesce_req before ack");
    check_order("normal run", hist.ack_rise, hist.clamp_rise, "ack before clamp");
    check_order("normal run", hist.clamp_rise, hist.clocks_off, "clamp before cg_en off");
    check_order("normal run", hist.clocks_off, hist.scan_rise, "cg_en off before scan_en");
    check_order("normal run", hist.scan_last_fall, hist.reset_rise, "scan_en low before reset");
    check_order("normal run", hist.reset_rise, hist.clocks_on, "reset_req before cg_en on");
    check_order("normal run", hist.clocks_on, hist.done_rise, "cg_en on before reset_done");
    check_order("normal run", hist.done_rise, hist.reset_fall, "reset_done before reset_req falls");
    check_order("normal run", hist.reset_fall, hist.done_fall, "reset_req before reset_done falls");
    check_order("normal run", hist.done_fall, hist.clamp_fall, "reset_done low before clamp");
    check_order("normal run", hist.clamp_fall, hist.quiesce_fall, "clamp before quiesce_req");
    check_order("normal run", hist.quiesce_fall, hist.ack_fall, "quiesce_req before ack falls");
    check_order("normal run", hist.ack_fall, hist.end_pulse, "ack low before done");
    if (hist.cg_at_reset_rise != 0) error("normal run: reset_req rose with clocks on");
    expect_mission("normal run");
    if (seq_status.busy) error("normal run: still busy");
  endtask

  // Quiesce timeout, including an acknowledge in the expiry cycle. The wait
  // starts in the cycle before quiesce_req shows at the port, and the
  // synchronizer shows an acknowledge two cycles after the first edge that
  // samples it. An acknowledge sampled L edges after quiesce_req rose is
  // therefore seen in wait cycle L + 2, and latency T - 2 lands exactly in
  // the expiry cycle of timeout T.
  task automatic test_quiesce_timeout();
    localparam int unsigned TIMEOUT = 12;
    $display("--- quiesce timeout");
    for (int latency = TIMEOUT - 6; latency <= TIMEOUT + 2; latency++) begin
      power_on();
      glb_cfg.quiesce_timeout = 16'(TIMEOUT);
      u_partition.quiesce_rise_latency = latency;
      pulse_ctrl(1, 0, 0, 0);
      if (latency <= TIMEOUT - 2) begin
        expect_result($sformatf("ack latency %0d", latency), RESULT_FAIL);
      end else begin
        expect_result($sformatf("ack latency %0d", latency), RESULT_QUIESCE_TIMEOUT);
        if (hist.clamp_rise >= 0) error("quiesce timeout: clamp rose");
      end
      step(20);
      expect_mission($sformatf("ack latency %0d", latency));
    end
    power_on();
    u_partition.quiesce_never_rises = 1;
    pulse_ctrl(1, 0, 0, 0);
    expect_result("ack never", RESULT_QUIESCE_TIMEOUT);
    if (part_ctrl.quiesce_req) error("ack never: quiesce_req not withdrawn");
    if (hist.clamp_rise >= 0) error("ack never: clamp rose");
  endtask

  // Every other timeout of the table, and the recover command
  task automatic test_timeouts();
    bit seen;
    $display("--- timeouts and recover");

    // Acknowledge stuck high before the request
    power_on();
    u_partition.quiesce_forced_high = 1;
    step(4);
    pulse_ctrl(1, 0, 0, 0);
    expect_result("ack stuck before request", RESULT_ACK_STUCK);
    if (hist.quiesce_rise >= 0) error("ack stuck before request: quiesce_req rose");
    u_partition.quiesce_forced_high = 0;

    // Acknowledge stuck high after release
    power_on();
    u_partition.quiesce_never_falls = 1;
    pulse_ctrl(1, 0, 0, 0);
    expect_result("ack stuck after release", RESULT_ACK_STUCK);
    expect_mission("ack stuck after release");

    // Reset done stuck high before the request, then a recover with the
    // partition repaired
    power_on();
    pulse_ctrl(1, 0, 0, 0);
    step(20);
    u_partition.reset_forced_high = 1;
    expect_result("reset done stuck before request", RESULT_RESET_TIMEOUT);
    check_faulted("reset done stuck before request", 0);
    u_partition.reset_forced_high = 0;
    pulse_ctrl(0, 0, 0, 1);
    expect_result("recover after stuck done", RESULT_RECOVERED);
    expect_mission("recover after stuck done");

    // Reset done never rises, recover while still broken, then repaired
    power_on();
    u_partition.reset_never_rises = 1;
    pulse_ctrl(1, 0, 0, 0);
    expect_result("reset done never rises", RESULT_RESET_TIMEOUT);
    check_faulted("reset done never rises", 1);
    pulse_ctrl(0, 1, 0, 0);
    pulse_ctrl(1, 0, 0, 0);
    step(50);
    if (!guard_seq_state.flags.faulted) error("faulted left by start or abort");
    pulse_ctrl(0, 0, 0, 1);
    expect_result("recover still broken", RESULT_RESET_TIMEOUT);
    check_faulted("recover still broken", 1);
    u_partition.reset_never_rises = 0;
    pulse_ctrl(0, 0, 0, 1);
    expect_result("recover repaired", RESULT_RECOVERED);
    expect_mission("recover repaired");

    // Reset done never falls
    power_on();
    u_partition.reset_never_falls = 1;
    pulse_ctrl(1, 0, 0, 0);
    expect_result("reset done never falls", RESULT_RESET_TIMEOUT);
    check_faulted("reset done never falls", 0);
    u_partition.reset_never_falls = 0;
    pulse_ctrl(0, 0, 0, 1);
    expect_result("recover after done stuck", RESULT_RECOVERED);
    expect_mission("recover after done stuck");

    // A recover when not faulted does nothing
    pulse_ctrl(0, 0, 0, 1);
    wait_done(seen);
    if (seen) error("recover when not faulted gave a done");
  endtask

  // Reset waits, swept across the expiry at every start phase. Each reset
  // wait starts in the cycle before reset_req changes at the port, so the
  // last latency that wins is T - 2, as for the quiesce wait, however long
  // the clock restore waits for its reference cycle. The partition model
  // needs a latency of 2 or more to answer after the request is sampled.
  // A timeout of 3 can expire before the restore, and the wait for
  // reset_done low needs a timeout of 4 to get past the first wait.
  task automatic test_reset_timeouts();
    int unsigned timeouts[2][2] = '{'{3, 12}, '{4, 12}};
    $display("--- reset timeouts at every start phase");
    for (int kind = 0; kind < 2; kind++) begin
      for (int index = 0; index < 2; index++) begin
        for (int start_phase = 0; start_phase < 4; start_phase++) begin
          for (int latency = 2; latency <= int'(timeouts[kind][index]) + 2; latency++) begin
            reset_timeout_run(kind == 1, timeouts[kind][index], latency, start_phase);
          end
        end
      end
    end
    $display("  %0d errors so far", errors);
  endtask

  task automatic reset_timeout_run(input bit fall, input int unsigned timeout, input int latency,
                                   input int start_phase);
    string wait_name = fall ? "low" : "high";
    string name = $sformatf(
        "reset %s timeout %0d latency %0d start phase %0d", wait_name, timeout, latency, start_phase
    );
    power_on(start_phase);
    glb_cfg.reset_timeout = 16'(timeout);
    if (fall) begin
      u_partition.reset_rise_latency = 2;
      u_partition.reset_fall_latency = latency;
    end else begin
      u_partition.reset_rise_latency = latency;
    end
    pulse_ctrl(1, 0, 0, 0);
    if (latency <= int'(timeout) - 2) begin
      expect_result(name, RESULT_FAIL);
      expect_mission(name);
      return;
    end
    expect_result(name, RESULT_RESET_TIMEOUT);
    step(2);
    if (!guard_seq_state.flags.faulted) error($sformatf("%s: not faulted", name));
    if (!part_ctrl.clamp || !part_ctrl.quiesce_req || part_ctrl.reset_req == fall)
      error($sformatf("%s: outputs not held", name));
    glb_cfg.reset_timeout = 16'd100;
    default_partition();
    step(20);
    pulse_ctrl(0, 0, 0, 1);
    expect_result({name, ", recover"}, RESULT_RECOVERED);
    step(2);
    expect_mission(name);
  endtask

  task automatic check_faulted(input string name, input bit reset_high);
    blh_part_ctrl_t held;
    step(2);
    held = part_ctrl;
    if (!guard_seq_state.flags.faulted) error($sformatf("%s: not faulted", name));
    if (!held.clamp || !held.quiesce_req || held.reset_req != reset_high)
      error($sformatf("%s: clamp, quiesce_req or reset_req not held", name));
    step(300);
    if (part_ctrl.clamp != held.clamp || part_ctrl.quiesce_req != held.quiesce_req ||
        part_ctrl.reset_req != held.reset_req)
      error($sformatf("%s: faulted outputs moved", name));
    if (seq_status.busy) error($sformatf("%s: busy while faulted", name));
  endtask

  // Abort at every cycle of a run
  int worst_abort = 0;
  int worst_drop_abort = 0;
  bit slow_engine = 0;

  task automatic test_aborts();
    int run_length;
    bit seen;
    $display("--- abort in every state");

    // Abort and start in one cycle
    power_on();
    pulse_ctrl(1, 1, 0, 0);
    expect_result("abort with start", RESULT_ABORTED);
    if (hist.quiesce_rise >= 0) error("abort with start: quiesce_req rose");

    // Budget abort
    power_on();
    pulse_ctrl(1, 0, 0, 0);
    step(30);
    pulse_ctrl(0, 1, 1, 0);
    expect_result("budget abort", RESULT_BUDGET);

    // Find the run length, then abort at each cycle of it from each start
    // phase, once with the default engine and no scan-enable pipeline, and
    // once with long windows, a slow engine and the deepest pipeline
    for (int shape = 0; shape < 2; shape++) begin
      power_on();
      slow_engine = shape == 1;
      se_depth = (shape == 1) ? SE_DEPTH_MAX : 0;
      pulse_ctrl(1, 0, 0, 0);
      wait_done(seen);
      run_length = hist.end_pulse - hist.quiesce_rise + 8;
      for (int offset = 0; offset < run_length; offset++) begin
        for (int start_phase = 0; start_phase < 4; start_phase++) begin
          abort_at(offset, start_phase);
        end
      end
      $display("  engine shape %0d: %0d abort points, worst so far %0d cycles, %0d errors so far",
               shape, 4 * run_length, worst_abort, errors);
    end
    slow_engine = 0;
    se_depth = 0;
    $display("  worst abort to clamp and reset_req: %0d cycles at the sequencer, %0d at the ports",
             worst_abort, worst_abort + ABORT_TRANSIT);
    $display("  worst abort with clamp high and clocks still on: %0d cycles at the sequencer",
             worst_drop_abort);
    if (worst_drop_abort == 0) error("no abort met the clock drop at scan entry");
  endtask

  // Aborts late in the release
  task automatic test_late_aborts();
    int start;
    int reset_done_offset;
    int done_offset;
    bit seen;
    $display("--- aborts after reset_done has risen");

    // Time an unaborted run
    power_on();
    pulse_ctrl(1, 0, 0, 0);
    start = cycle;
    wait_done(seen);
    if (!seen || hist.done_rise < 0) begin
      error("late aborts: reference run did not complete");
      return;
    end
    reset_done_offset = hist.done_rise - start;
    done_offset = hist.end_pulse - start;
    $display("  reset_done rises %0d cycles and done shows %0d cycles after the start",
             reset_done_offset, done_offset);

    late_abort("abort one cycle after reset_done rises", reset_done_offset, RESULT_ABORTED);
    late_abort("abort in the last cycle before done", done_offset - 1, RESULT_ABORTED);
    late_abort("abort in the cycle done shows", done_offset, RESULT_FAIL);
  endtask

  // Abort offset cycles after the start and check the release and result
  task automatic late_abort(input string name, input int offset, input blh_result_e expected);
    power_on();
    pulse_ctrl(1, 0, 0, 0);
    step(offset);
    ctrl.abort_run = 1'b1;
    step();
    ctrl = '0;
    expect_result(name, expected);
    if (hist.reset_rise >= 0 && hist.reset_rise > hist.done_rise)
      error($sformatf("%s: reset raised again after reset_done", name));
    if (hist.done_fall < 0 || hist.clamp_fall < hist.done_fall)
      error($sformatf("%s: release did not complete the reset handshake", name));
    step(20);
    expect_mission(name);
    if (done_count != 0) error($sformatf("%s: more than one done", name));

    // Check that the abort left nothing behind for the next run
    clear_history();
    pulse_ctrl(1, 0, 0, 0);
    expect_result({name, ", next run"}, RESULT_FAIL);
    step(20);
  endtask

  task automatic abort_at(input int offset, input int start_phase);
    int abort_cycle;
    bit done_risen;
    bit clamp_before;
    bit before_drop;
    int reach;
    bit seen;
    string name = $sformatf("abort at %0d, start phase %0d", offset, start_phase);
    power_on(start_phase);
    pulse_ctrl(1, 0, 0, 0);
    step(offset);
    if (done_count != 0) begin
      done_count = 0;
      return;
    end
    done_risen = hist.done_rise >= 0;
    clamp_before = part_ctrl.clamp;
    before_drop = part_ctrl.clamp && hist.clocks_off < 0;
    abort_cycle = cycle + 1;
    ctrl.abort_run = 1'b1;
    reach = -1;
    // Measure cycles until clamp and reset_req with scan_en and tp_en low
    for (int waited = 0; waited < ABORT_LIMIT + 40; waited++) begin
      step();
      ctrl = '0;
      if (part_ctrl.clamp && part_ctrl.reset_req && !part_ctrl.scan_en && part_ctrl.tp_en == '0) begin
        reach = cycle - abort_cycle;
        break;
      end
      if (done_count != 0) break;
    end
    wait_done(seen);
    if (!seen) begin
      error($sformatf("%s: no done", name));
      return;
    end
    // Every abort sampled before the done report shows gives ABORTED
    if (last_done.result != RESULT_ABORTED)
      error($sformatf(
            "%s: result %s, done %0d cycles after the abort",
            name,
            last_done.result.name(),
            hist.end_pulse - abort_cycle
            ));
    if (done_risen) begin
      // Release completes without a second reset
      if (hist.reset_rise >= 0 && hist.reset_rise > hist.done_rise)
        error($sformatf("%s: reset raised again after reset_done", name));
    end else if (clamp_before || hist.clamp_rise >= 0) begin
      if (reach < 0 || reach > int'(SEQ_ABORT_LIMIT))
        error($sformatf("%s: clamp and reset_req after %0d cycles", name, reach));
      if (reach > worst_abort) worst_abort = reach;
      if (before_drop && reach > worst_drop_abort) worst_drop_abort = reach;
      if (hist.done_fall < 0 || hist.clamp_fall < hist.done_fall)
        error($sformatf("%s: exit did not complete the reset handshake", name));
    end else begin
      // Withdrawn before the acknowledge, nothing else touched
      if (hist.quiesce_rise >= 0 &&
          (hist.quiesce_fall < 0 || hist.quiesce_fall - abort_cycle > int'(QUIESCE_LIMIT)))
        error($sformatf(
              "%s: quiesce_req not withdrawn in time (rise %0d fall %0d abort %0d)",
              name,
              hist.quiesce_rise,
              hist.quiesce_fall,
              abort_cycle
              ));
      if (hist.reset_rise >= 0) error($sformatf("%s: reset raised before the acknowledge", name));
    end
    step(20);
    expect_mission(name);
  endtask

  // Warm reset at every cycle of a run
  bit [7:0] phase_hit;
  int recoveries = 0;

  task automatic test_warm_reset();
    int run_length;
    bit seen;
    $display("--- warm reset in every state, scan-enable depth %0d", SE_DEPTH_MAX);
    se_depth = SE_DEPTH_MAX;
    power_on();
    pulse_ctrl(1, 0, 0, 0);
    wait_done(seen);
    run_length = hist.end_pulse - hist.quiesce_rise + 8;
    phase_hit  = '0;
    for (int offset = 0; offset < run_length; offset++) begin
      for (int hold = 1; hold <= 5; hold += 4) begin
        for (int start_phase = 0; start_phase < 4; start_phase++) begin
          warm_reset_at(offset, hold, start_phase);
        end
      end
    end
    $display("  %0d warm reset points done, %0d recoveries, phases hit %b, %0d errors so far",
             8 * run_length, recoveries, phase_hit, errors);
    // Every handshake phase must have met a warm reset
    for (int phase = 0; phase < 8; phase++) begin
      if (!phase_hit[phase]) error($sformatf("warm reset: handshake phase %0d never hit", phase));
    end

    se_depth = 0;

    // Warm reset while faulted keeps the partition faulted
    power_on();
    u_partition.reset_never_rises = 1;
    pulse_ctrl(1, 0, 0, 0);
    expect_result("faulted before warm reset", RESULT_RESET_TIMEOUT);

    // Let the end reach sm_done first, so the guard keeps no copy of it
    step(20);
    warm_rst_n = 1'b0;
    step(4);
    warm_rst_n = 1'b1;
    wait_done(seen);
    if (seen) error("warm reset while faulted: done reported");
    if (!guard_seq_state.flags.faulted) error("warm reset while faulted: faulted flag lost");
    if (!part_ctrl.clamp || !part_ctrl.reset_req) error("warm reset while faulted: outputs lost");
    u_partition.reset_never_rises = 0;
    pulse_ctrl(0, 0, 0, 1);
    expect_result("recover after warm reset", RESULT_RECOVERED);
    expect_mission("recover after warm reset");
  endtask

  task automatic warm_reset_at(input int offset, input int hold, input int start_phase);
    bit out_of_service;
    bit seen;
    int phase;
    string name = $sformatf(
        "warm reset at %0d for %0d, start phase %0d", offset, hold, start_phase
    );
    power_on(start_phase);
    pulse_ctrl(1, 0, 0, 0);
    step(offset);
    if (done_count != 0) begin
      done_count = 0;
      return;
    end
    warm_rst_n = 1'b0;
    // Wait for the freeze, then note what it caught
    while (!guard_freeze) step();
    step();
    out_of_service = guard_seq_state.flags.out_of_service;
    phase = 0;
    if (part_ctrl.quiesce_req && !part_quiesce_ack) phase = 1;
    if (part_ctrl.quiesce_req && part_quiesce_ack && !part_ctrl.clamp) phase = 2;
    if (part_ctrl.clamp && !part_ctrl.reset_req && !part_reset_done && hist.reset_rise < 0)
      phase = 3;
    if (part_ctrl.reset_req && !part_reset_done) phase = 4;
    if (part_ctrl.reset_req && part_reset_done) phase = 5;
    if (part_ctrl.clamp && !part_ctrl.reset_req && part_reset_done) phase = 6;
    if (!part_ctrl.quiesce_req && part_quiesce_ack) phase = 7;
    phase_hit[phase] = 1'b1;
    step(hold);
    warm_rst_n = 1'b1;
    while (guard_freeze) step();
    done_count = 0;
    if (out_of_service) begin
      wait_done(seen);
      if (!seen) error($sformatf("%s: recovery never ended", name));
      else if (last_done.result != RESULT_RECOVERED)
        error($sformatf("%s: recovery result %s", name, last_done.result.name()));
      else recoveries++;
      if (seen && !seq_status.recovering && hist.end_pulse < 0)
        error($sformatf("%s: recovering not reported", name));
    end else begin
      // The guard keeps the end of a run in its release wait, or one that was
      // just reported, and the sequencer reports it once after the thaw
      step(100);
      if (done_count > 1) error($sformatf("%s: %0d dones after the thaw", name, done_count));
      else if (done_count == 1 && last_done.result != RESULT_FAIL)
        error($sformatf("%s: kept end with result %s", name, last_done.result.name()));
      else if (done_count == 0 && phase == 7)
        error($sformatf("%s: run end in the release wait lost", name));
    end
    step(20);
    expect_mission(name);
    // A new run works after the recovery
    clear_history();
    pulse_ctrl(1, 0, 0, 0);
    expect_result({name, ", next run"}, RESULT_FAIL);
  endtask

  // Power-on reset in mid-run puts mission values on the partition at once
  task automatic test_power_on_reset();
    $display("--- power-on reset in mid-run");
    for (int offset = 10; offset < 60; offset += 7) begin
      power_on();
      pulse_ctrl(1, 0, 0, 0);
      step(offset);
      #2;
      por_n = 1'b0;
      #1;
      if (!is_mission(part_ctrl) || part_ctrl.quiesce_req || guard_seq_state.flags != '0)
        error($sformatf("power-on reset at %0d: guard not at mission values", offset));
      step(3);
      por_n = 1'b1;
      warm_rst_n = 1'b1;
      step(30);
      if (done_count != 0) error("power-on reset: run end reported");
      expect_mission("power-on reset");
    end
  endtask

  initial begin
    por_n = 1'b0;
    warm_rst_n = 1'b0;
    ctrl = '0;
    glb_cfg = '0;
    clear_history();
    test_normal_run();
    test_quiesce_timeout();
    test_timeouts();
    test_reset_timeouts();
    test_aborts();
    test_late_aborts();
    test_warm_reset();
    test_power_on_reset();
    errors += u_partition.protocol_errors;
    $display("--- %0d cg_en changes out of service checked, %0d of them clock restores under reset",
             cg_changes, cg_restores);
    if (cg_restores == 0) error("no clock restore was checked");
    $display("--- %0d reset_req rises checked against scan_en, %0d of them at the deepest wait",
             reset_rises, deep_settles);
    if (deep_settles == 0) error("no reset_req rise waited for the deepest pipeline");
    if (errors == 0) begin
      $display("PASS blh_part_seq_tb (worst abort %0d cycles at the ports, limit %0d)",
               worst_abort + ABORT_TRANSIT, ABORT_LIMIT);
      $finish;
    end else begin
      $display("FAIL blh_part_seq_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
