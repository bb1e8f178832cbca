// Safety-manager agent

// One sm_done pulse
typedef struct {
  int unsigned partition;
  int unsigned result;
  longint unsigned cycle;
} blh_top_done_t;

// One fault report taken from the stream
typedef struct {
  int unsigned partition;
  int unsigned code;
  int unsigned interval;
  longint unsigned cycle;
} blh_top_report_t;

// A run end that owes or may owe a fault report
typedef struct {
  int unsigned result;
  bit required;
  longint unsigned cycle;
  bit alternate_valid;
  int unsigned alternate_result;
} blh_top_owed_t;

class blh_sm_agent;
  localparam int unsigned PARTS = blh_build_pkg::NUM_PARTITIONS;

  virtual blh_sm_if vif;
  // Percentage of cycles with fault_ready high
  int unsigned ready_percent = 50;
  blh_top_done_t dones[$];
  blh_top_report_t reports[$];
  int unsigned irq_cycles;
  longint unsigned cycle;

  protected bit held_valid;
  protected bit [31:0] held_fields;

  // Ports that the run-end count follows besides its own
  virtual blh_apb_if apb_vif;
  virtual blh_tap_if tap_vif;
  virtual blh_part_if part_vif;

  // Run-end count per partition. Every request may end once, merged requests
  // end once together, and a run that raised quiesce_req must end unless a
  // warm reset drops it.
  int unsigned ends_allowed[PARTS];
  bit ends_unbounded[PARTS];
  bit run_open[PARTS];
  bit run_maybe[PARTS];
  bit run_clamped[PARTS];
  bit run_kept[PARTS];
  bit run_doubt[PARTS];
  longint unsigned run_doubt_cycle[PARTS];
  int unsigned tap_requests[PARTS];
  blh_top_owed_t owed[PARTS][$];
  longint unsigned last_request[PARTS];
  bit request_waits[PARTS];
  int unsigned count_errors;
  int unsigned counted_dones;
  int unsigned counted_reports;
  int unsigned counted_warm_resets;

  // Mirrors of the request registers
  protected bit [31:0] keyon_mask;
  protected bit [31:0] periodic_mask;
  protected bit [31:0] timer_period;

  // Warm reset in progress, as seen at rst_n
  protected bit warm_window;
  protected longint unsigned warm_fall;
  protected longint unsigned warm_rise;
  protected bit warm_rose;
  protected bit [PARTS-1:0] warm_keeps;
  protected bit rst_q = 1'b1;
  protected bit [PARTS-1:0] quiesce_q;

  function new(virtual blh_sm_if vif);
    this.vif = vif;
  endfunction

  task init();
    vif.test_req = '0;
    vif.abort = '0;
    vif.fault_ready = 1'b0;
  endtask

  // Pulse one request bit for a cycle
  task request(int unsigned partition);
    @(negedge vif.clk);
    vif.test_req[partition] = 1'b1;
    @(negedge vif.clk);
    vif.test_req[partition] = 1'b0;
  endtask

  task abort(int unsigned partition);
    @(negedge vif.clk);
    vif.abort[partition] = 1'b1;
    @(negedge vif.clk);
    vif.abort[partition] = 1'b0;
  endtask

  // Watch done pulses and take fault reports with random ready
  task run();
    forever begin
      bit ready;
      @(negedge vif.clk);
      cycle++;
      for (int unsigned p = 0; p < PARTS; p++) begin
        if (vif.done[p]) begin
          blh_top_done_t item;
          item.partition = p;
          item.result = vif.result[p];
          item.cycle = cycle;
          dones.push_back(item);
          blh_top_log::info($sformatf("sm_done partition %0d result %0d", p, item.result));
        end
      end
      if (vif.irq) irq_cycles++;

      // Fields must hold while a report waits
      if (held_valid && vif.fault_valid &&
          held_fields != {vif.fault_partition, vif.fault_code, vif.fault_interval}) begin
        blh_top_log::error("fault report changed while waiting for ready");
      end
      ready = ($urandom % 100) < ready_percent;
      vif.fault_ready = ready;
      if (vif.fault_valid && ready) begin
        blh_top_report_t item;
        item.partition = vif.fault_partition;
        item.code = vif.fault_code;
        item.interval = vif.fault_interval;
        item.cycle = cycle;
        reports.push_back(item);
        blh_top_log::info($sformatf(
                          "fault report partition %0d code %0d interval %0d",
                          item.partition,
                          item.code,
                          item.interval
                          ));
        held_valid = 0;
      end else begin
        held_valid  = vif.fault_valid;
        held_fields = 32'({vif.fault_partition, vif.fault_code, vif.fault_interval});
      end
    end
  endtask

  // Remove and return the first done of a partition; 0 if none
  function bit take_done(int unsigned partition, output blh_top_done_t item);
    foreach (dones[i]) begin
      if (dones[i].partition == partition) begin
        item = dones[i];
        dones.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  function bit take_report(int unsigned partition, output blh_top_report_t item);
    foreach (reports[i]) begin
      if (reports[i].partition == partition) begin
        item = reports[i];
        reports.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction
  // ---------------------------------------------------------------------------
  // Run-end count
  // ---------------------------------------------------------------------------

  // Sample after rst_n falls that shows the first frozen cycle, and the
  // smallest edge H' of the warm-reset sequence. Both follow the reach stages
  // that the freeze passes.
  localparam int unsigned WARM_FREEZE_SAMPLE = 3 + blh_pkg::FABRIC_STAGES;
  localparam int unsigned WARM_SHORT_EDGE = 4 + blh_pkg::FABRIC_STAGES;

  function void attach(virtual blh_apb_if apb_vif, virtual blh_tap_if tap_vif,
                       virtual blh_part_if part_vif);
    this.apb_vif  = apb_vif;
    this.tap_vif  = tap_vif;
    this.part_vif = part_vif;
  endfunction

  protected function void count_error(string message);
    count_errors++;
    blh_top_log::error({"run-end count: ", message});
  endfunction

  // Follow requests, run starts, run ends and fault reports once per cycle,
  // sampled after the falling edge where every input for the next rising
  // edge is set
  task count();
    fork
      watch_tap();
    join_none
    forever begin
      @(negedge vif.clk);
      #1ps;
      count_cycle();
    end
  endtask

  protected function void count_cycle();
    longint unsigned now = part_vif.cycle;
    if (part_vif.por_n !== 1'b1) begin
      count_clear();
      return;
    end
    count_warm(now);
    count_ends(now);
    count_reports(now);
    count_starts();
    count_inputs(now);
  endfunction

  // Forget everything at por_n, which discards every request and report
  protected function void count_clear();
    for (int unsigned p = 0; p < PARTS; p++) begin
      ends_allowed[p] = 0;
      ends_unbounded[p] = 0;
      run_open[p] = 0;
      run_maybe[p] = 0;
      run_clamped[p] = 0;
      run_kept[p] = 0;
      run_doubt[p] = 0;
      tap_requests[p] = 0;
      owed[p].delete();
      request_waits[p] = 0;
      quiesce_q[p] = part_vif.quiesce_req[p];
    end
    keyon_mask = 0;
    periodic_mask = 0;
    timer_period = 0;
    warm_window = 0;
    rst_q = part_vif.rst_n;
  endfunction

  // Follow a warm reset from the fall of rst_n, with edge 1 the first edge
  // that samples it low and edge H the first that samples it high again
  protected function void count_warm(longint unsigned now);
    bit rst = part_vif.rst_n;
    if (!rst && rst_q) begin
      warm_window = 1;
      warm_fall   = now;
      warm_rose   = 0;
      counted_warm_resets++;
    end
    if (rst && !rst_q && warm_window) begin
      warm_rise = now;
      warm_rose = 1;
    end
    rst_q = rst;
    if (!warm_window) return;

    // Keep the runs that the first frozen cycle shows out of service or in
    // their release wait
    if (now == warm_fall + WARM_FREEZE_SAMPLE) begin
      for (int unsigned p = 0; p < PARTS; p++) warm_keeps[p] = part_vif.clamp[p] || run_clamped[p];
    end

    // Requests count again from edge H' + 3, sampled after edge H' + 2
    if (warm_rose && now >= warm_fall + warm_edge_high() + 2) begin
      count_after_warm();
      warm_window = 0;
    end
  endfunction

  // Edge H', the larger of H and 4 + S
  protected function longint unsigned warm_edge_high();
    longint unsigned high = warm_rise - warm_fall + 1;
    return (high > WARM_SHORT_EDGE) ? high : WARM_SHORT_EDGE;
  endfunction

  // Drop the pending requests and keep the runs that must end. A run whose
  // end the ports cannot place, and one end that may have been on its way
  // from the sequencer, are allowed but not required.
  protected function void count_after_warm();
    for (int unsigned p = 0; p < PARTS; p++) begin
      int unsigned open = (run_open[p] || run_maybe[p]) ? 1 : 0;
      run_kept[p] = run_open[p] && warm_keeps[p];
      if (run_open[p] && !warm_keeps[p]) begin
        run_open[p]  = 0;
        run_maybe[p] = 1;
      end
      ends_allowed[p]   = open + ((ends_allowed[p] > open) ? 1 : 0) + tap_requests[p];
      ends_unbounded[p] = 0;
      request_waits[p]  = 0;
    end
    keyon_mask = 0;
    periodic_mask = 0;
    timer_period = 0;
  endfunction

  // Count each sm_done against the requests and runs open for its partition
  protected function void count_ends(longint unsigned now);
    for (int unsigned p = 0; p < PARTS; p++) begin
      int unsigned result;
      bit of_run;
      bit known;
      bit own_end;
      if (vif.done[p] !== 1'b1) continue;
      result = vif.result[p];

      // The scheduler still knows a run that no warm reset kept, recovered
      // or may have dropped
      known = run_open[p] && !run_kept[p];

      // A run ends only once quiesce_req and then quiesce_ack have fallen,
      // except when a timeout holds it or a warm reset kept its end. An end
      // before that cancels a request behind the run.
      of_run = (run_open[p] || run_maybe[p]) &&
          (part_vif.quiesce_req[p] !== 1'b1 || result == MODEL_RESET_TIMEOUT) &&
          (part_vif.quiesce_ack[p] !== 1'b1 || run_kept[p] ||
           result inside {MODEL_RESET_TIMEOUT, MODEL_ACK_STUCK});

      // An end taken for the run's may have been the cancellation or refusal
      // of a request, which the run's own end can follow. A kept or recovered
      // run can also end with a result of its recovery after it.
      own_end = result inside {MODEL_PASS, MODEL_FAIL, MODEL_QUIESCE_TIMEOUT} ||
          (run_kept[p] && result inside {MODEL_RECOVERED, MODEL_RESET_TIMEOUT, MODEL_ACK_STUCK});
      if (!of_run && run_doubt[p] && own_end) begin
        foreach (owed[p][i]) if (owed[p][i].cycle == run_doubt_cycle[p]) owed[p][i].required = 0;
        of_run = 1;
      end

      // An ABORTED or BUDGET end that follows a doubted one leaves open which
      // of the two was the run's, so the report may carry either code
      if (!of_run && run_doubt[p] && (result == MODEL_ABORTED || result == MODEL_BUDGET)) begin
        foreach (owed[p][i]) begin
          if (owed[p][i].cycle == run_doubt_cycle[p]) begin
            owed[p][i].alternate_valid  = 1;
            owed[p][i].alternate_result = result;
          end
        end
      end
      // A cancellation is ABORTED, and a refusal of the request behind a run
      // that the scheduler knows comes after the run's own end, so only an
      // ABORTED end of such a run is in doubt. After a warm reset a request
      // can also be refused before the end of a kept or recovered run.
      run_doubt[p] = of_run && (result == MODEL_ABORTED || (result == MODEL_BUDGET && !known));
      run_doubt_cycle[p] = now;
      counted_dones++;
      if (result > MODEL_ACK_STUCK) begin
        count_error($sformatf("partition %0d: sm_done with result %0d, not a result code", p, result
                    ));
      end
      if (ends_allowed[p] > 0) begin
        ends_allowed[p]--;
      end else if (!ends_unbounded[p]) begin
        count_error($sformatf(
                    "partition %0d: sm_done result %0d with no request or run left to end, a second end",
                    p,
                    result
                    ));
      end
      if (!of_run && (result == MODEL_PASS || result == MODEL_FAIL ||
                      result == MODEL_QUIESCE_TIMEOUT)) begin
        count_error(
            $sformatf(
            "partition %0d: sm_done result %0d with no run that raised quiesce_req", p, result));
      end
      if (result != MODEL_PASS) begin
        blh_top_owed_t item;
        item.result = result;
        item.required = of_run || !(result == MODEL_ABORTED || result == MODEL_BUDGET);
        item.cycle = now;
        item.alternate_valid = 0;
        item.alternate_result = 0;
        owed[p].push_back(item);
      end
      if (of_run) begin
        run_open[p] = 0;
        run_maybe[p] = 0;
        run_clamped[p] = 0;
      end
      request_waits[p] = 0;
    end
  endfunction

  // Return 1 when a run end may carry a report with this code
  protected function bit owes_code(blh_top_owed_t item, int unsigned code);
    return item.result == code || (item.alternate_valid && item.alternate_result == code);
  endfunction

  // Match each report taken to the oldest run end of its partition with its code
  protected function void count_reports(longint unsigned now);
    int unsigned p;
    int unsigned code;
    int match = -1;
    if (vif.fault_valid !== 1'b1 || vif.fault_ready !== 1'b1) return;
    p = vif.fault_partition;
    code = vif.fault_code;
    counted_reports++;
    if (p >= PARTS) begin
      count_error($sformatf("fault report names partition %0d", p));
      return;
    end

    // Two ends with one code may be a run's and a cancelled request's, so
    // the report goes to the one that owes it
    foreach (owed[p][i]) begin
      if (owes_code(owed[p][i], code) && owed[p][i].cycle < now && owed[p][i].required) begin
        match = i;
        break;
      end
    end
    if (match < 0) begin
      foreach (owed[p][i]) begin
        if (owes_code(owed[p][i], code) && owed[p][i].cycle < now) begin
          match = i;
          break;
        end
      end
    end
    if (match < 0) begin
      count_error(
          $sformatf(
          "partition %0d: fault report code %0d matches no run end, a second report", p, code));
      return;
    end
    for (int i = 0; i < match; i++) begin
      if (owed[p][i].required && !owes_code(owed[p][i], code)) begin
        count_error($sformatf(
                    "partition %0d: no fault report for the end with result %0d in cycle %0d before a later report",
                    p,
                    owed[p][i].result,
                    owed[p][i].cycle
                    ));
      end
    end
    for (int i = 0; i <= match; i++) void'(owed[p].pop_front());
  endfunction

  // Open a run at each rise of quiesce_req
  protected function void count_starts();
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (part_vif.quiesce_req[p] === 1'b1 && !quiesce_q[p]) begin
        // A run dropped by a warm reset is known dead once the next one starts
        if (run_maybe[p]) begin
          run_maybe[p] = 0;
          if (ends_allowed[p] > 0) ends_allowed[p]--;
        end
        if (run_open[p]) begin
          count_error($sformatf("partition %0d: quiesce_req rose before the last run ended", p));
        end else if (ends_allowed[p] == 0 && !ends_unbounded[p]) begin
          count_error($sformatf("partition %0d: quiesce_req rose with no request open", p));
        end
        run_open[p] = 1;
        run_clamped[p] = 0;
        run_kept[p] = 0;
        run_doubt[p] = 0;
      end
      if (run_open[p] && part_vif.clamp[p] === 1'b1) run_clamped[p] = 1;
      quiesce_q[p] = (part_vif.quiesce_req[p] === 1'b1);
    end
  endfunction

  // Requests from the safety manager and from register writes on APB
  protected function void count_inputs(longint unsigned now);
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (vif.test_req[p] === 1'b1 && vif.abort[p] !== 1'b1) count_request(p, now, 0, 1);
    end
    if (apb_vif.PSEL === 1'b1 && apb_vif.PENABLE === 1'b1 && apb_vif.PREADY === 1'b1 &&
        apb_vif.PWRITE === 1'b1 && apb_vif.PSLVERR !== 1'b1) begin
      count_write(now, apb_vif.PADDR, apb_vif.PWDATA, apb_vif.PSTRB, 0);
    end
  endfunction

  protected function void count_request(int unsigned p, longint unsigned now, bit from_tap,
                                        bit must_end);
    if (from_tap) tap_requests[p]++;
    else if (warm_window) return;
    ends_allowed[p]++;
    if (must_end && !from_tap && !warm_window) begin
      request_waits[p] = 1;
      last_request[p]  = now;
    end
  endfunction

  // A write that can request runs, whichever port it came from
  protected function void count_write(longint unsigned now, bit [15:0] addr, bit [31:0] data,
                                      bit [3:0] strobes, bit from_tap);
    bit [31:0] mask;
    bit [31:0] bits;
    bit [15:0] word_addr = addr & 16'hFFFC;
    for (int unsigned b = 0; b < 4; b++) mask[8*b+:8] = {8{strobes[b]}};
    bits = data & mask;
    case (word_addr)
      blh_top_regs::CMD_START: begin
        for (int unsigned p = 0; p < PARTS; p++) if (bits[p]) count_request(p, now, from_tap, 1);
      end
      blh_top_regs::CMD_RECOVER: begin
        for (int unsigned p = 0; p < PARTS; p++) if (bits[p]) count_request(p, now, from_tap, 0);
      end
      blh_top_regs::CMD_KEYON: begin
        if (bits[0]) begin
          for (int unsigned p = 0; p < PARTS; p++) begin
            if (keyon_mask[p]) count_request(p, now, from_tap, 0);
          end
        end
      end
      blh_top_regs::KEYON_MASK: keyon_mask = (keyon_mask & ~mask) | bits;
      blh_top_regs::PERIODIC_MASK: periodic_mask = (periodic_mask & ~mask) | bits;
      blh_top_regs::TIMER_PERIOD: timer_period = (timer_period & ~mask) | bits;
      default: ;
    endcase

    // The timer may request any number of runs until a reset clears it
    if (timer_period != 0) begin
      for (int unsigned p = 0; p < PARTS; p++) if (periodic_mask[p]) ends_unbounded[p] = 1;
    end
  endfunction

  // Follow the TAP pins and count every register-access write at its update
  protected task watch_tap();
    int unsigned state = 0;
    bit [3:0] ir = 4'b0001;
    bit [3:0] ir_shift;
    bit [49:0] dr;
    forever begin
      @(posedge tap_vif.tck or negedge tap_vif.trst_n or negedge part_vif.por_n);
      if (tap_vif.trst_n !== 1'b1 || part_vif.por_n !== 1'b1) begin
        state = 0;
        ir = 4'b0001;
        continue;
      end

      // Take the scan bits, with a status capture read as zeros
      case (state)
        3: dr = '0;
        4: dr = {tap_vif.tdi, dr[49:1]};
        10: ir_shift = 4'b0001;
        11: ir_shift = {tap_vif.tdi, ir_shift[3:1]};
        default: ;
      endcase
      state = blh_tap_agent::next_state(state, tap_vif.tms);
      if (state == 15) ir = ir_shift;
      if (state == 8 && ir == blh_tap_agent::IR_REGACC && dr[1:0] == 2'd2) begin
        count_write(part_vif.cycle, dr[17:2], dr[49:18], 4'hF, 1);
      end
    end
  endtask

  // Return 1 while a run or a required report is still to come
  function bit count_open();
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (run_open[p]) return 1;
      foreach (owed[p][i]) if (owed[p][i].required) return 1;
    end
    return 0;
  endfunction

  // Take every report, wait for the open runs, and fail on any end still missing
  task count_finish(int unsigned limit);
    int unsigned waited = 0;
    if (part_vif.por_n !== 1'b1 || part_vif.rst_n !== 1'b1 || warm_window) begin
      blh_top_log::info("run-end count: the test ended in a reset, open ends not checked");
      return;
    end
    ready_percent = 100;
    while (count_open() && waited < limit) begin
      @(negedge vif.clk);
      waited++;
    end
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (run_open[p]) begin
        count_error($sformatf("partition %0d: a run that raised quiesce_req never ended", p));
      end
      foreach (owed[p][i]) begin
        if (owed[p][i].required) begin
          count_error($sformatf(
                      "partition %0d: no fault report for the end with result %0d in cycle %0d",
                      p,
                      owed[p][i].result,
                      owed[p][i].cycle
                      ));
        end
      end
    end
    blh_top_log::info($sformatf(
                      "run-end count: %0d sm_done, %0d fault reports, %0d warm resets, %0d errors",
                      counted_dones,
                      counted_reports,
                      counted_warm_resets,
                      count_errors
                      ));
  endtask
endclass
