// Fail-log record path testbench

module blh_diag_record_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;

  localparam int unsigned P = NUM_PARTITIONS;

  // A run takes about 24,000 cycles, so a stuck record path stops here
  localparam longint unsigned CYCLE_LIMIT = 200_000;

  // Flops between the slice's output flops and the record path: the reach
  // stages and the fabric's port flops
  localparam int unsigned SLICE_STAGES = FABRIC_ONE_WAY - 1;

  // Cycles for a record, a drop or a credit to settle on both sides
  localparam int unsigned SETTLE_CYCLES = 2 * FABRIC_ROUND_TRIP + 4;

  logic clk;
  logic rst_n;

  blh_record_msg_t [P-1:0] model_record;
  blh_slice_status_t [P-1:0] model_status;
  blh_record_msg_t [P-1:0] up_record_q[SLICE_STAGES];
  blh_slice_status_t [P-1:0] up_status_q[SLICE_STAGES];
  logic [P-1:0] down_credit_q[SLICE_STAGES];
  blh_record_msg_t [P-1:0] slice_record;
  blh_slice_status_t [P-1:0] slice_status;
  blh_slice_status_t [P-1:0] central_status;
  blh_record_msg_t fabric_record;
  logic log_credit;
  logic [P-1:0] record_credit;
  logic [P-1:0] record_dropped;

  logic log_pop;
  blh_log_status_t log_status;
  blh_log_status_t log_seen;
  int unsigned pop_gap;
  logic [P-1:0] rerun_grant;
  logic [P-1:0] report_pending;
  logic [P-1:0] sm_done;
  logic [P-1:0][3:0] sm_result;
  logic fault_valid;
  logic [PART_W-1:0] fault_partition;
  logic [3:0] fault_code;
  logic [3:0] fault_interval;
  logic irq;
  blh_irq_t irq_status;
  blh_part_result_t [P-1:0] part_result;

  // Slice models
  blh_fail_record_t send_queue[P][$];
  blh_fail_record_t sent[P][$];
  blh_fail_record_t logged[$];
  bit credit_held[P];
  bit inflight[P];
  bit giveup_request[P];
  bit discard_level[P];
  int unsigned sends[P];
  int unsigned credits[P];
  int unsigned giveups;
  bit pop_enable;
  bit pop_once;
  int unsigned sequence_number;
  int unsigned errors;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Model the reach stages and the fabric's port flops in both directions
  always_ff @(posedge clk) begin
    up_record_q[0]   <= rst_n ? model_record : '0;
    up_status_q[0]   <= rst_n ? model_status : '0;
    down_credit_q[0] <= rst_n ? record_credit : '0;
    for (int unsigned stage = 1; stage < SLICE_STAGES; stage++) begin
      up_record_q[stage]   <= up_record_q[stage-1];
      up_status_q[stage]   <= up_status_q[stage-1];
      down_credit_q[stage] <= down_credit_q[stage-1];
    end
  end

  assign slice_record = up_record_q[SLICE_STAGES-1];
  assign slice_status = up_status_q[SLICE_STAGES-1];

  blh_fabric_record u_record (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .slice_fabric_record       (slice_record),
      .slice_fabric_status       (slice_status),
      .fabric_diag_record        (fabric_record),
      .diag_fabric_record_credit (log_credit),
      .fabric_slice_record_credit(record_credit),
      .fabric_diag_record_dropped(record_dropped)
  );

  // Pass the status on with the drops the record path counted
  always_comb begin
    central_status = slice_status;
    for (int unsigned p = 0; p < P; p++) begin
      central_status[p].record_dropped = record_dropped[p];
    end
  end

  blh_diag u_diag (
      .clk                      (clk),
      .por_n                    (rst_n),
      .rst_n                    (rst_n),
      .fabric_diag_record       (fabric_record),
      .diag_fabric_record_credit(log_credit),
      .fabric_diag_status       (central_status),
      .diag_fabric_rerun_grant  (rerun_grant),
      .sched_diag_end           ('0),
      .diag_sched_report_pending(report_pending),
      .sm_done                  (sm_done),
      .sm_result                (sm_result),
      .sm_fault_valid           (fault_valid),
      .sm_fault_ready           (1'b1),
      .sm_fault_partition       (fault_partition),
      .sm_fault_code            (fault_code),
      .sm_fault_interval        (fault_interval),
      .irq                      (irq),
      .diag_access_log          (log_status),
      .access_diag_log_pop      (log_pop),
      .diag_access_irq          (irq_status),
      .access_diag_irq_clear    ('0),
      .access_diag_irq_enable   ('0),
      .diag_access_result       (part_result)
  );

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  // Model the log input register of Access
  always_ff @(posedge clk) begin
    log_seen <= log_status;
  end

  // Drive the slices and the log port once per cycle. A pop waits until the
  // last one has come back through both unit ports.
  always @(posedge clk) begin
    cycle++;
    if (cycle == CYCLE_LIMIT) begin
      $display("FAIL: diag record path test, watchdog after %0d cycles, %0d errors", cycle,
               errors);
      $fatal(1, "record path test stopped by its cycle watchdog");
    end
    if (log_pop) begin
      logged.push_back(log_seen.record);
    end
    if (pop_gap != 0) begin
      pop_gap--;
    end
    log_pop <= 1'b0;
    if ((pop_enable || pop_once) && log_seen.not_empty && (pop_gap == 0)) begin
      log_pop <= 1'b1;
      pop_gap = UNIT_ROUND_TRIP;
    end
    pop_once = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      model_record[p].valid <= 1'b0;
      model_status[p].record_dropped <= 1'b0;
      model_status[p].record_discard <= discard_level[p];
      if (rst_n && down_credit_q[SLICE_STAGES-1][p]) begin
        if (credit_held[p]) begin
          fail($sformatf("slice %0d: credit while one is held", p));
        end
        credit_held[p] = 1'b1;
        inflight[p] = 1'b0;
        credits[p]++;
      end
      if (giveup_request[p]) begin
        giveup_request[p] = 1'b0;
        if (inflight[p]) begin
          model_status[p].record_dropped <= 1'b1;
          inflight[p] = 1'b0;
          giveups++;
        end
      end else if (discard_level[p]) begin
        inflight[p] = 1'b0;
      end else if (credit_held[p] && send_queue[p].size() != 0) begin
        model_record[p].valid  <= 1'b1;
        model_record[p].record <= send_queue[p][0];
        sent[p].push_back(send_queue[p].pop_front());
        credit_held[p] = 1'b0;
        inflight[p] = 1'b1;
        sends[p]++;
      end
    end
  end

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    model_record = '0;
    model_status = '0;
    log_pop = 1'b0;
    pop_gap = 0;
    pop_enable = 1'b0;
    pop_once = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      send_queue[p].delete();
      sent[p].delete();
      credit_held[p] = 1'b1;
      inflight[p] = 1'b0;
      giveup_request[p] = 1'b0;
      discard_level[p] = 1'b0;
      sends[p] = 0;
      credits[p] = 0;
    end
    logged.delete();
    giveups = 0;
    cycles(4);
    rst_n = 1'b1;
    cycles(2);
  endtask

  function automatic blh_fail_record_t make_record(int unsigned p);
    blh_fail_record_t record;
    sequence_number++;
    record.kind = blh_record_kind_e'(sequence_number & 1);
    record.partition = PART_W'(p);
    record.interval = INTERVAL_W'(sequence_number);
    record.pattern = PATTERN_W'(sequence_number);
    record.expected = {$urandom, $urandom};
    record.actual = {$urandom, $urandom};
    return record;
  endfunction

  task automatic send(int unsigned p, int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      send_queue[p].push_back(make_record(p));
    end
  endtask

  task automatic wait_entries(int unsigned entries, int unsigned limit);
    for (int unsigned waited = 0; waited < limit; waited++) begin
      if (int'(log_status.entries) == int'(entries)) return;
      cycles(1);
    end
    fail($sformatf("log holds %0d entries, %0d expected", log_status.entries, entries));
  endtask

  // Pop the log empty and let anything still in flight arrive
  task automatic drain_log();
    pop_enable = 1'b1;
    for (int unsigned quiet = 0; quiet < 40; quiet++) begin
      if (log_seen.not_empty || log_pop || (pop_gap != 0)) quiet = 0;
      cycles(1);
    end
    pop_enable = 1'b0;
  endtask

  function automatic int unsigned from_slice(int unsigned p);
    int unsigned count = 0;
    foreach (logged[index]) begin
      if (int'(logged[index].partition) == int'(p)) count++;
    end
    return count;
  endfunction

  // Records logged from one slice, in order
  function automatic void check_logged(string what, int unsigned p, int unsigned first,
                                       int unsigned count);
    int unsigned seen = 0;
    foreach (logged[index]) begin
      if (int'(logged[index].partition) != int'(p)) continue;
      if (seen >= count || first + seen >= sent[p].size()) begin
        fail($sformatf("%s: extra record from slice %0d in the log", what, p));
      end else if (logged[index] != sent[p][first+seen]) begin
        fail($sformatf("%s: slice %0d record %0d wrong or out of order", what, p, seen));
      end
      seen++;
    end
    if (seen != count) begin
      fail($sformatf("%s: %0d records of slice %0d logged, %0d expected", what, seen, p, count));
    end
  endfunction

  // Fill the log from slice 0
  task automatic fill_log(string what);
    send(0, LOG_DEPTH);
    wait_entries(LOG_DEPTH, 400);
    cycles(20);
    if (!credit_held[0]) fail($sformatf("%s: last fill credit not returned", what));
  endtask

  // Send one record into the full log, where it waits without its credit
  task automatic send_into_full_log(string what, int unsigned slice);
    fill_log(what);
    send(slice, 1);
    cycles(60);
    if (credit_held[slice]) fail($sformatf("%s: credit returned while the log was full", what));
  endtask

  // Check the dropped count and the credit after the waiting record has gone,
  // then that the log holds only the fill
  task automatic check_removed(string what, int unsigned slice, int unsigned dropped);
    cycles(SETTLE_CYCLES);
    if (log_status.dropped != 16'(dropped)) begin
      fail($sformatf("%s: dropped count %0d, %0d expected", what, log_status.dropped, dropped));
    end
    if (!credit_held[slice]) fail($sformatf("%s: credit not returned after the %s", what, what));
    drain_log();
    check_logged(what, 0, 0, LOG_DEPTH);
    if (slice != 0) check_logged(what, slice, 0, 0);
    $display("[%0d]   %0d records logged, dropped count %0d", cycle, logged.size(),
             log_status.dropped);
  endtask

  // A record sent into a full log waits without its credit, then is dropped
  task automatic test_drop_full();
    int unsigned slice = 1 % P;
    $display("[%0d] drop of a record sent into a full log", cycle);
    reset_all();
    send_into_full_log("drop", slice);
    if (log_status.entries != 8'(LOG_DEPTH)) fail("drop: log count changed while full");
    giveup_request[slice] = 1'b1;
    check_removed("drop", slice, 1);
  endtask

  // A discard removes the waiting record without counting it
  task automatic test_discard_full();
    int unsigned slice = 2 % P;
    $display("[%0d] discard of a record waiting on a full log", cycle);
    reset_all();
    send_into_full_log("discard", slice);
    discard_level[slice] = 1'b1;
    cycles(2);
    discard_level[slice] = 1'b0;
    check_removed("discard", slice, 0);
  endtask

  // A drop that meets the log taking the record counts it once only
  task automatic test_drop_race();
    int unsigned slice = 1 % P;
    int unsigned taken = 0;
    int unsigned removed = 0;
    $display("[%0d] drop against a freed log entry, offsets 0 to 12", cycle);
    for (int unsigned offset = 0; offset <= 12; offset++) begin
      int unsigned dropped_before;
      reset_all();
      fill_log("race");
      send(slice, 1);
      cycles(20);
      dropped_before = log_status.dropped;
      fork
        begin
          cycles(offset);
          giveup_request[slice] = 1'b1;
        end
        begin
          cycles(6);
          pop_once = 1'b1;
        end
      join
      cycles(SETTLE_CYCLES);
      if (!credit_held[slice] || credits[slice] != sends[slice]) begin
        fail($sformatf("race %0d: %0d credits for %0d sends", offset, credits[slice], sends[slice]
             ));
      end
      drain_log();
      if (from_slice(slice) != 0) begin
        taken++;
        check_logged("race", slice, 0, 1);
        if (log_status.dropped != 16'(dropped_before)) fail("race: a logged record counted");
      end else begin
        removed++;
        check_logged("race", slice, 0, 0);
        if (log_status.dropped != 16'(dropped_before + 1))
          fail("race: a removed record not counted");
      end
    end
    $display("[%0d]   logged %0d times, dropped %0d times", cycle, taken, removed);
    if (taken == 0 || removed == 0) fail("race: both outcomes were not reached");
  endtask

  // Random traffic with drops: every record is logged once or counted once
  task automatic test_random();
    int unsigned total_sent = 0;
    int unsigned total_logged;
    $display("[%0d] random records, drops and pops from %0d slices", cycle, P);
    reset_all();
    for (int unsigned step = 0; step < 20000; step++) begin
      for (int unsigned p = 0; p < P; p++) begin
        if ($urandom_range(99) < 3 && send_queue[p].size() < 2) send(p, 1);
        if (inflight[p] && $urandom_range(99) < 2) giveup_request[p] = 1'b1;
      end
      pop_enable = ($urandom_range(99) < ((step / 2000) % 2 ? 5 : 60));
      cycles(1);
    end
    pop_enable = 1'b1;
    for (int unsigned p = 0; p < P; p++) begin
      while (send_queue[p].size() != 0) cycles(1);
    end
    drain_log();
    total_logged = logged.size();
    for (int unsigned p = 0; p < P; p++) begin
      int unsigned position = 0;
      total_sent += sends[p];
      if (credits[p] != sends[p]) begin
        fail($sformatf("random: slice %0d got %0d credits for %0d sends", p, credits[p], sends[p]));
      end
      foreach (logged[index]) begin
        if (int'(logged[index].partition) != int'(p)) continue;
        while (position < sent[p].size() && sent[p][position] != logged[index]) position++;
        if (position == sent[p].size()) begin
          fail($sformatf("random: slice %0d record logged out of order or twice", p));
          break;
        end
        position++;
      end
    end
    $display("[%0d]   %0d sent, %0d logged, %0d dropped, %0d drops asked", cycle, total_sent,
             total_logged, log_status.dropped, giveups);
    if (total_sent != total_logged + int'(log_status.dropped)) begin
      fail("random: records lost or duplicated");
    end
    if (log_status.dropped == 0) fail("random: no drop removed a record");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("record path test: %0d partitions, reach stages %0d, seed %0d", P, FABRIC_STAGES,
             seed);
    errors = 0;
    sequence_number = 0;
    cycle = 0;
    test_drop_full();
    test_discard_full();
    test_drop_race();
    test_random();
    if (errors == 0) begin
      $display("PASS: diag record path test");
    end else begin
      $display("FAIL: diag record path test, %0d errors", errors);
    end
    $finish;
  end

endmodule
