// Slice back-to-back signature testbench

module blh_slice_stream_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_model_pkg::*;

  localparam int unsigned MAX_PATTERNS = 8;
  localparam int unsigned TIMEOUT_CYCLES = 100000;
  localparam int unsigned PART = 1;

  typedef logic [NUM_CHAINS-1:0] chain_state_t[MAX_CHAIN_LEN];

  chain_state_t chain_pos;
  logic [63:0] expected_signature[MAX_INTERVALS];
  logic [63:0] expected_pattern_signature[MAX_INTERVALS][MAX_PATTERNS];
  int patterns_of[MAX_INTERVALS];
  int intervals;
  int length;
  int table_latency;
  int credit_latency;
  int abort_after;
  bit bare;
  blh_fail_record_t records[$];
  int errors;
  int checks;

  // Port timing of the current run
  bit scan_en_q;
  int last_shift;
  int last_capture;
  int loads;
  int shifts_in_load;
  int boundary_checks;
  int boundary_late;
  int worst_late;
  bit watch;

  `include "blh_slice_unit_common.svh"
  `include "blh_slice_unit_signatures.svh"

  // Capture of every domain: each position takes its neighbour inverted
  function automatic void capture_all(inout chain_state_t pos);
    chain_state_t next;
    for (int j = 0; j < length; j++) begin
      next[j] = ~pos[(j+1)%length] ^ NUM_CHAINS'(j * 5 + 1);
    end
    for (int j = 0; j < length; j++) pos[j] = next[j];
  endfunction

  // Capture a load unless the run has no capture pulses
  function automatic void capture_response(inout chain_state_t pos);
    if (!bare) capture_all(pos);
  endfunction

  // Scan partition with every domain at 1:1 and one capture pulse per domain
  assign scan_out = chain_pos[0];

  always @(posedge clk) begin
    chain_state_t next;
    next = chain_pos;
    if (cg_en == '1 && scan_en) begin
      for (int j = 0; j < length - 1; j++) next[j] = next[j+1];
      next[length-1] = scan_in;
    end else if (cg_en[0] && !scan_en) begin
      capture_all(next);
    end
    chain_pos <= next;
  end

  // Central side: table replies and record credits after fixed latencies.
  // It takes nothing from the slice while rst_n is low, because the fabric
  // and the central units are in reset with the slice, and a slice flop that
  // saw no falling reset edge still shows its start value until the first
  // clock edge.
  always @(posedge clk) begin
    down.table_rsp.valid <= 1'b0;
    down.ctrl.record_credit <= 1'b0;
    down.ctrl.rerun_grant <= 1'b0;
    if (rst_n && up.prefetch.valid) answer_prefetch(table_latency);
    if (rst_n && up.record.valid) begin
      records.push_back(up.record.record);
      fork
        begin
          repeat (credit_latency) @(posedge clk);
          down.ctrl.record_credit <= 1'b1;
        end
      join_none
    end
    if (rst_n && up.status.rerun_req && !up.status.rerun_active && !down.ctrl.rerun_grant) begin
      down.ctrl.rerun_grant <= 1'b1;
    end
  end

  // Check the first shift of every load of the normal pass against the
  // capture timing: t0 + dead_pre + 1 + stagger of the last domain, then
  // dead_post and one more cycle, with every domain at 1:1
  always @(negedge clk) begin
    if (watch && clamp) begin
      if (scan_en && cg_en == '1) begin
        if (shifts_in_load == 0 && loads > 0) begin
          int expected;
          expected = bare ? last_shift + 1 : last_shift + int'(cfg.dead_pre) + 1 + NUM_DOMAINS - 1
              + int'(cfg.dead_post) + 1;
          boundary_checks++;
          if (cycle != expected) begin
            boundary_late++;
            if (cycle - expected > worst_late) worst_late = cycle - expected;
          end
        end
        shifts_in_load++;
        last_shift = cycle;
        if (shifts_in_load == length) begin
          shifts_in_load = 0;
          loads++;
        end
      end
    end
  end

  task automatic fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR %s", text);
  endtask

  // Run one configuration; intervals in fail_mask carry a wrong golden
  task automatic run_case(input string name, input int chain_length, input int divider,
                          input int count, input int patterns, input bit diag,
                          input logic [MAX_INTERVALS-1:0] fail_mask_in, input int allowed_late);
    logic [MAX_INTERVALS-1:0] fail_mask;
    int waited;
    int expected_records;
    int index;
    blh_slice_done_t done;
    fail_mask = fail_mask_in;
    rst_n = 1'b0;
    snap_word = '0;
    down = '0;
    records.delete();
    length = chain_length;
    intervals = count;
    for (int j = 0; j < MAX_CHAIN_LEN; j++) chain_pos[j] = '0;
    glb_cfg = '{
        rerun_limit: 24'hFFFFFF,
        log_stall_limit: 16'hFFFF,
        reset_timeout: 16'hFFFF,
        quiesce_timeout: 16'hFFFF
    };
    cfg = '0;
    cfg.mode = MODE_BIST;
    cfg.diag_en = diag;
    cfg.num_intervals_m1 = INTERVAL_W'(count - 1);
    cfg.divider_m1 = 3'(divider - 1);
    cfg.chain_len_m1 = LEN_W'(chain_length - 1);
    cfg.dead_pre = 4'd0;
    cfg.dead_post = 4'd0;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      cfg.pulses[domain]  = bare ? 3'd0 : 3'd1;
      cfg.stagger[domain] = 4'(domain);
      cfg.ratio[domain]   = RATIO_1;
    end
    for (int interval = 0; interval < MAX_INTERVALS; interval++) begin
      patterns_of[interval] = patterns;
      table_entries[interval] = '0;
      table_entries[interval].seed = {$urandom, $urandom | 32'h1};
      table_entries[interval].ctrl.patterns_m1 = PATTERN_W'(patterns - 1);
      table_entries[interval].ctrl.tp_en = NUM_TP'(interval);
    end
    build_expected(intervals, length);
    expected_records = 0;
    for (int interval = 0; interval < count; interval++) begin
      table_entries[interval].golden = fail_mask[interval] ? ~expected_signature[interval]
          : expected_signature[interval];
      if (fail_mask[interval]) expected_records += diag ? 1 + patterns : 1;
    end

    release_reset();
    send_snapshot();
    watch = 1'b1;
    scan_en_q = 1'b0;
    loads = 0;
    shifts_in_load = 0;
    boundary_checks = 0;
    boundary_late = 0;
    worst_late = 0;
    start_run();
    waited = 0;
    while (!up.status.done.valid && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
      down.ctrl.abort_run = (abort_after != 0) && (waited == abort_after);
    end
    done  = up.status.done;
    watch = 1'b0;
    repeat (20) @(negedge clk);
    $display(
        "%s: L=%0d S=%0d, %0d intervals of %0d, done after %0d cycles, %0d of %0d boundaries late (worst %0d), %0d records",
        name, chain_length, divider, count, patterns, waited, boundary_late, boundary_checks,
        worst_late, records.size());

    checks++;
    if (waited >= TIMEOUT_CYCLES) fail($sformatf("%s: run never ended", name));

    // An aborted run only has to end ABORTED with the records sent before
    if (abort_after != 0) begin
      checks++;
      if (done.result != RESULT_ABORTED) fail($sformatf("%s: result %0d", name, done.result));
      checks++;
      if (records.size() > expected_records) fail($sformatf("%s: too many records", name));
      return;
    end
    checks++;
    fail_mask = fail_mask & MAX_INTERVALS'((1 << count) - 1);
    if (done.result != ((fail_mask != '0) ? RESULT_FAIL : RESULT_PASS) ||
        done.fail_bitmap != fail_mask) begin
      fail($sformatf("%s: result %0d bitmap %h", name, done.result, done.fail_bitmap));
    end
    checks++;
    if (allowed_late >= 0 && boundary_late > allowed_late) begin
      fail($sformatf("%s: %0d load boundaries later than the capture timing", name, boundary_late));
    end
    checks++;
    if (records.size() != expected_records) begin
      fail($sformatf("%s: %0d records, expected %0d", name, records.size(), expected_records));
    end

    // Interval records first, in order, then the pattern records of each rerun
    index = 0;
    for (int interval = 0; interval < count && index < records.size(); interval++) begin
      if (fail_mask[interval]) begin
        checks++;
        if (records[index].kind != RECORD_INTERVAL || records[index].interval != interval
            || records[index].actual != expected_signature[interval]
            || records[index].expected != table_entries[interval].golden
            || records[index].partition != PART_W'(PART)) begin
          fail($sformatf(
               "%s: interval record %0d wrong (interval %0d actual %h, expected %h)",
               name,
               index,
               records[index].interval,
               records[index].actual,
               expected_signature[interval]
               ));
        end
        index++;
      end
    end
    for (int interval = 0; interval < count && diag; interval++) begin
      if (fail_mask[interval]) begin
        for (int pattern = 0; pattern < patterns && index < records.size(); pattern++) begin
          checks++;
          if (records[index].kind != RECORD_PATTERN || records[index].interval != interval
              || int'(records[index].pattern) != pattern
              || records[index].actual != expected_pattern_signature[interval][pattern]) begin
            fail($sformatf(
                 "%s: pattern record %0d wrong (interval %0d pattern %0d)",
                 name,
                 index,
                 records[index].interval,
                 records[index].pattern
                 ));
          end
          index++;
        end
      end
    end
    checks++;
    if (scan_en || clamp || reset_req || quiesce_req || cg_en != '1) begin
      fail($sformatf("%s: partition not back at mission values", name));
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    watch = 1'b0;
    credit_latency = 1;
    abort_after = 0;
    bare = 1'b0;

    // One-pattern intervals with the table reply in the cycle after the
    // request, so only the compare could hold a boundary
    $display("slice stream: one-pattern intervals, quick table and credits");
    table_latency = 0;
    run_case("quick_L8_S2", 8, 2, 16, 1, 1'b0, 16'h0000, 0);
    run_case("quick_L8_S2_fail", 8, 2, 16, 1, 1'b0, 16'h0101, 0);
    run_case("quick_L4_S1", 4, 1, 16, 1, 1'b0, 16'h8001, 0);
    run_case("quick_L2_S2", 2, 2, 16, 1, 1'b0, 16'h0000, 0);
    run_case("quick_L1_S1", 1, 1, 16, 1, 1'b0, 16'h0000, 0);
    run_case("quick_L1_S1_fail", 1, 1, 16, 1, 1'b0, 16'h0421, 0);
    run_case("quick_L1_S8", 1, 8, 16, 1, 1'b0, 16'h0000, 0);

    // No capture pulses and no dead time, so a pattern lasts its shifts and
    // one cycle. The compare keeps up from four shifts at divider 1 and three
    // at divider 2, and holds shorter loads by a few cycles.
    bare = 1'b1;
    run_case("bare_L4_S1", 4, 1, 16, 1, 1'b0, 16'h0810, 0);
    run_case("bare_L3_S2", 3, 2, 16, 1, 1'b0, 16'h0000, 0);
    run_case("bare_L3_S1", 3, 1, 16, 1, 1'b0, 16'h0000, -1);
    run_case("bare_L2_S2", 2, 2, 16, 1, 1'b0, 16'h0000, -1);
    run_case("bare_L1_S1", 1, 1, 16, 1, 1'b0, 16'h0000, -1);
    run_case("bare_L1_S4", 1, 4, 16, 1, 1'b0, 16'h0000, -1);
    bare = 1'b0;
    table_latency = 1;

    // Pattern boundaries inside intervals and back-to-back failing intervals
    run_case("multi_L3_S1", 3, 1, 6, 4, 1'b0, 16'h003F, 0);

    // Reruns with a pattern record after every unload. Only the first load
    // of each rerun waits, for its grant, unless the credits come back slowly.
    $display("slice stream: reruns with per-pattern records");
    run_case("rerun_L4_S1", 4, 1, 4, 8, 1'b1, 16'h0006, 2);
    run_case("rerun_L1_S1", 1, 1, 3, 8, 1'b1, 16'h0004, 1);
    credit_latency = 12;
    run_case("rerun_L2_S1_slow_credit", 2, 1, 3, 8, 1'b1, 16'h0003, -1);
    credit_latency = 1;

    // Abort with records queued behind a slow credit, then a run that must
    // still find its credit
    credit_latency = 40;
    abort_after = 120;
    run_case("abort_queued_records", 1, 1, 16, 1, 1'b0, 16'hFFFF, -1);
    abort_after = 0;
    credit_latency = 1;
    run_case("after_abort", 2, 1, 8, 2, 1'b1, 16'h0081, -1);

    // A slower table: only the prefetch may hold a boundary
    table_latency = 6;
    run_case("slow_table_L6_S2", 6, 2, 8, 1, 1'b0, 16'h0000, -1);

    $display("slice stream: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS blh_slice_stream_tb");
      $finish;
    end else begin
      $display("FAIL blh_slice_stream_tb");
      $fatal(1);
    end
  end

endmodule
