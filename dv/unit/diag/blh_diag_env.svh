// Diag testbench environment

class diag_env;
  localparam int unsigned GRANT_WINDOW = CENTRAL_ROUND_TRIP + 8;
  localparam int unsigned END_FLIGHT = FABRIC_ONE_WAY + 2 + UNIT_PORT_STAGES;

  virtual blh_diag_if vif;
  virtual blh_diag_if mon;
  diag_knobs knobs;
  diag_slice slices[P];
  int unsigned errors;
  longint unsigned cycle;

  // Fabric model toward the fail log
  int unsigned credits;
  int unsigned rr_next;

  // Expected state
  blh_fail_record_t log_expected[$];
  int unsigned dropped_expected;
  int unsigned dropped_history[$];
  blh_irq_t irq_expected;
  bit [P-1:0] report_expected;
  bit [P-1:0] report_landing;
  logic [3:0] report_code[P];
  logic [3:0] report_interval[P];
  logic [P-1:0] done_expected;
  logic [P-1:0][3:0] result_expected;
  blh_part_result_t result_register[P];
  blh_run_end_t deferred;
  int unsigned end_flight[P];
  longint unsigned last_sched_end[P];

  // Rerun tracking
  bit rerun_busy;
  int unsigned rerun_owner;
  bit rerun_seen;
  int unsigned rerun_age;
  int unsigned total_grants;
  logic [P-1:0] active_prev;

  // Counters
  int unsigned records_in;
  int unsigned records_out;
  int unsigned reports;
  int unsigned ends;
  int unsigned races;
  int unsigned collisions;
  int unsigned overflow_ends;
  bit stop_traffic;

  function new(virtual blh_diag_if vif, virtual blh_diag_if mon);
    this.vif = vif;
    this.mon = mon;
    knobs = new();
    for (int unsigned p = 0; p < P; p++) begin
      slices[p] = new(p, knobs);
    end
    errors = 0;
    clear();
  endfunction

  function void clear();
    cycle = 0;
    credits = LOG_DEPTH;
    rr_next = 0;
    log_expected.delete();
    dropped_expected = 0;
    dropped_history.delete();
    irq_expected = '0;
    report_expected = '0;
    report_landing = '0;
    done_expected = '0;
    deferred = '0;
    rerun_busy = 0;
    stop_traffic = 0;
    for (int unsigned p = 0; p < P; p++) begin
      result_register[p] = '{result: RESULT_NONE, diag_overflow: 1'b0, fail_bitmap: '0};
      end_flight[p] = 0;
      last_sched_end[p] = 0;
    end
  endfunction

  // Warm reset, waiting fault reports survive it
  function void clear_warm();
    bit [P-1:0] kept;
    logic [3:0] kept_code[P];
    logic [3:0] kept_interval[P];
    kept = report_expected;
    kept_code = report_code;
    kept_interval = report_interval;
    clear();
    report_expected = kept;
    report_code = kept_code;
    report_interval = kept_interval;
  endfunction

  function void fail(string text);
    $display("ERROR: [%0d] %s", cycle, text);
    errors++;
  endfunction

  // Apply one run end as Diag must see it
  function void take_end(blh_run_end_t run_end, ref logic [P-1:0] done_next, ref blh_irq_t set);
    int unsigned p;
    p = run_end.partition;
    ends++;
    done_next[p] = 1'b1;
    result_expected[p] = run_end.result;
    result_register[p] = '{
        result: run_end.result,
        diag_overflow: run_end.diag_overflow,
        fail_bitmap: run_end.fail_bitmap
    };
    set.done = 1'b1;
    if ((run_end.admitted && (run_end.result != RESULT_PASS)) ||
        (run_end.result == RESULT_RECOVERED)) begin
      if (report_expected[p] || report_landing[p]) begin
        fail($sformatf("testbench sent a second report for partition %0d", p));
      end
      report_landing[p] = 1;
      report_code[p] = run_end.result;
      report_interval[p] = lowest_set(run_end.fail_bitmap);
      set.fault = 1'b1;
    end
  endfunction

  // Check the outputs of the cycle just ended, then drive the next one
  function void step();
    logic [P-1:0] done_next;
    blh_irq_t set;
    blh_run_end_t sched_end;
    cycle++;
    done_next = '0;
    set = '0;

    // Outputs that follow last cycle's events
    if (mon.sm_done != done_expected) begin
      fail($sformatf("sm_done %b, expected %b", mon.sm_done, done_expected));
    end
    for (int unsigned p = 0; p < P; p++) begin
      if (done_expected[p] && (mon.sm_result[p] != result_expected[p])) begin
        fail($sformatf(
             "partition %0d result %0d, expected %0d", p, mon.sm_result[p], result_expected[p]));
      end
      if (mon.result[p] != result_register[p]) begin
        fail($sformatf("partition %0d RESULT register differs", p));
      end
    end
    if (mon.report_pending != report_expected) begin
      fail($sformatf("report pending %b, expected %b", mon.report_pending, report_expected));
    end

    // A report slot fills in the cycle after its sm_done
    report_expected |= report_landing;
    report_landing = '0;
    if (mon.irq_status != irq_expected) begin
      fail($sformatf("irq status %b, expected %b", mon.irq_status, irq_expected));
    end
    if (mon.log.entries != 8'(log_expected.size())) begin
      fail($sformatf("log holds %0d, expected %0d", mon.log.entries, log_expected.size()));
    end
    if (dropped_history.size() > 1) begin
      if (mon.log.dropped != 16'(dropped_history[0])) begin
        fail($sformatf("dropped %0d, expected %0d", mon.log.dropped, dropped_history[0]));
      end
      void'(dropped_history.pop_front());
    end

    // Fail log traffic
    if (mon.log_pop && (log_expected.size() != 0)) begin
      if (!mon.log.not_empty) begin
        fail("log empty while records are expected");
      end else if (mon.log.record != log_expected[0]) begin
        fail($sformatf(
             "log head from partition %0d pattern %0d, expected partition %0d pattern %0d",
             mon.log.record.partition,
             mon.log.record.pattern,
             log_expected[0].partition,
             log_expected[0].pattern
             ));
      end
      void'(log_expected.pop_front());
      records_out++;
    end
    if (mon.record.valid) begin
      if (log_expected.size() == LOG_DEPTH) begin
        fail("record sent while the log was full");
      end
      log_expected.push_back(mon.record.record);
      records_in++;
      set.log = 1'b1;
    end
    for (int unsigned p = 0; p < P; p++) begin
      if (mon.status[p].record_dropped) begin
        set.log_drop = 1'b1;
        if (dropped_expected < 16'hFFFF) begin
          dropped_expected++;
        end
      end
    end
    dropped_history.push_back(dropped_expected);

    // Fault reports taken
    if (mon.fault_valid && mon.fault_ready) begin
      int unsigned p;
      p = mon.fault_partition;
      if (!report_expected[p]) begin
        fail($sformatf("unexpected fault report for partition %0d", p));
      end else if ((mon.fault_code != report_code[p]) ||
                   (mon.fault_interval != report_interval[p])) begin
        fail($sformatf(
             "partition %0d report code %0d interval %0d, expected %0d and %0d",
             p,
             mon.fault_code,
             mon.fault_interval,
             report_code[p],
             report_interval[p]
             ));
      end
      report_expected[p] = 0;
      reports++;
    end

    // Run ends; a scheduler end meeting a slice end of its partition waits a cycle
    if (deferred.valid) begin
      take_end(deferred, done_next, set);
      deferred = '0;
    end
    for (int unsigned p = 0; p < P; p++) begin
      if (mon.status[p].done.valid) begin
        blh_run_end_t run_end;
        run_end = '0;
        run_end.valid = 1'b1;
        run_end.partition = PART_W'(p);
        run_end.result = mon.status[p].done.result;
        run_end.fail_bitmap = mon.status[p].done.fail_bitmap;
        run_end.diag_overflow = mon.status[p].done.diag_overflow;
        run_end.admitted = 1'b1;
        take_end(run_end, done_next, set);
        if (mon.status[p].done.diag_overflow) begin
          set.rerun_overflow = 1'b1;
          overflow_ends++;
        end
      end
    end
    sched_end = mon.sched_end;
    if (sched_end.valid) begin
      if (mon.status[sched_end.partition].done.valid) begin
        deferred = sched_end;
        collisions++;
      end else begin
        take_end(sched_end, done_next, set);
      end
    end

    // Interrupt status, a set beating a clear
    if ((mon.irq_clear & set) != '0) begin
      races++;
    end
    irq_expected  = (irq_expected & ~mon.irq_clear) | set;
    done_expected = done_next;

    // One rerun at a time
    if (!$onehot0(mon.rerun_grant)) begin
      fail("several reruns granted at once");
    end
    if (rerun_busy) begin
      rerun_age++;
      if (mon.status[rerun_owner].rerun_active) begin
        rerun_seen = 1;
      end
      if ((rerun_seen && !mon.status[rerun_owner].rerun_active) ||
          mon.status[rerun_owner].done.valid || (!rerun_seen && (rerun_age > GRANT_WINDOW))) begin
        rerun_busy = 0;
      end
    end
    begin
      int unsigned active;
      active = 0;
      for (int unsigned p = 0; p < P; p++) begin
        active += mon.status[p].rerun_active;
      end
      if (active > 1) begin
        fail("several slices rerun at once");
      end
    end
    for (int unsigned p = 0; p < P; p++) begin
      if ($test$plusargs(
              "trace"
          ) && (mon.rerun_grant[p] || mon.status[p].done.valid ||
                (mon.status[p].rerun_active != active_prev[p]))) begin
        $display("  trace [%0d] p%0d grant %0d active %0d done %0d overflow %0d", cycle, p,
                 mon.rerun_grant[p], mon.status[p].rerun_active, mon.status[p].done.valid,
                 mon.status[p].done.diag_overflow);
      end
      active_prev[p] = mon.status[p].rerun_active;
      if (mon.rerun_grant[p]) begin
        if (rerun_busy && rerun_seen) begin
          fail($sformatf("rerun granted to %0d while %0d reruns", p, rerun_owner));
        end
        rerun_busy  = 1;
        rerun_owner = p;
        rerun_seen  = 0;
        rerun_age   = 0;
        total_grants++;
      end
      if (mon.status[p].rerun_active && rerun_busy && (rerun_owner != p)) begin
        fail($sformatf("partition %0d reruns without the grant", p));
      end
    end
  endfunction

  // Drive the inputs of the next cycle
  function void drive(ref blh_slice_status_t slice_status[P], input logic [P-1:0] grant_slice);
    blh_run_end_t sched_end;
    blh_irq_t clear_bits;

    // Slice behaviour, ends only while no report of the partition waits
    for (int unsigned p = 0; p < P; p++) begin
      blh_slice_done_t done;
      bit allow_end;
      if (end_flight[p] != 0) begin
        end_flight[p]--;
      end
      allow_end = !stop_traffic && !report_expected[p] && !report_landing[p] &&
          (end_flight[p] == 0);
      slices[p].step(grant_slice[p], allow_end, done);
      if (!done.valid && allow_end && chance(knobs.end_percent)) begin
        done.valid = 1'b1;
        case (draw(
            0, 4
        ))
          0: done.result = RESULT_PASS;
          1: done.result = RESULT_ABORTED;
          2: done.result = RESULT_RECOVERED;
          3: done.result = RESULT_RESET_TIMEOUT;
          default: done.result = RESULT_FAIL;
        endcase
        done.fail_bitmap = (done.result == RESULT_FAIL) ? MAX_INTERVALS'($urandom) | 16'h8000 : '0;
      end
      if (done.valid) begin
        end_flight[p] = END_FLIGHT;
        if (slices[p].rerun == diag_slice::RERUN_WANTED) begin
          slices[p].abandoned++;
        end
        slices[p].rerun = diag_slice::RERUN_NONE;
        slices[p].cooldown = 50;
        slices[p].status.rerun_req = 1'b0;
        slices[p].status.rerun_active = 1'b0;
      end
      slices[p].status.done = done;
      if (!stop_traffic && (slices[p].outbox.size() < 4) && chance(knobs.record_percent)) begin
        slices[p].outbox.push_back(slices[p].make_record());
      end
      slice_status[p] = slices[p].status;
    end

    // Send one record a cycle round-robin while the log has a free entry
    if (vif.record_credit) begin
      credits++;
    end
    vif.record <= '0;
    if (credits != 0) begin
      for (int unsigned offset = 0; offset < P; offset++) begin
        int unsigned p;
        p = (rr_next + offset) % P;
        if (slices[p].outbox.size() != 0) begin
          vif.record <= '{valid: 1'b1, record: slices[p].outbox.pop_front()};
          credits--;
          rr_next = (p + 1) % P;
          break;
        end
      end
    end

    // Scheduler ends, some for partitions that are also ending in the slice
    sched_end = '0;
    if (!stop_traffic && chance(knobs.sched_end_percent)) begin
      int unsigned p;
      p = draw(0, P - 1);
      // The scheduler sends ends of one partition at least two cycles apart
      sched_end.valid = (last_sched_end[p] + 2 <= cycle);
      last_sched_end[p] = cycle;
      sched_end.partition = PART_W'(p);
      sched_end.admitted = chance(50);
      case (draw(
          0, 3
      ))
        0: sched_end.result = RESULT_ABORTED;
        1: sched_end.result = RESULT_BUDGET;
        2: sched_end.result = RESULT_CRC;
        default: sched_end.result = RESULT_CONFIG;
      endcase
      if (sched_end.admitted && (report_expected[p] || report_landing[p] || (end_flight[p] != 0)))
      begin
        sched_end.admitted = 1'b0;
      end
      // Hold slice ends back until the report of this end shows, which the
      // port register of Diag delays by a cycle
      if (sched_end.valid && sched_end.admitted) begin
        end_flight[p] = 1 + UNIT_PORT_STAGES;
      end
    end
    vif.sched_end <= sched_end;

    vif.log_pop <= chance(knobs.pop_percent);
    vif.fault_ready <= chance(knobs.fault_ready_percent);
    clear_bits = '0;
    if (chance(knobs.clear_percent)) begin
      clear_bits = blh_irq_t'($urandom);
    end
    vif.irq_clear <= clear_bits;
    if (chance(1)) begin
      vif.irq_enable <= blh_irq_t'($urandom);
    end
  endfunction

  function void summary();
    $display("  records %0d in, %0d out, dropped %0d, ends %0d, reports %0d", records_in,
             records_out, dropped_expected, ends, reports);
    $display("  reruns granted %0d, overflow ends %0d, set-clear races %0d, end collisions %0d",
             total_grants, overflow_ends, races, collisions);
  endfunction

endclass
