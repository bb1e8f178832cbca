// Slice end-to-end smoke testbench

module blh_slice_smoke_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_model_pkg::*;

  localparam int unsigned LENGTH = 12;
  localparam int unsigned INTERVALS = 3;
  localparam int unsigned TABLE_LATENCY = 6;
  localparam int unsigned CREDIT_LATENCY = 5;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam int unsigned PART = 0;
  localparam int SCENARIO_ORDER[5] = '{0, 2, 3, 4, 1};

  typedef logic [NUM_CHAINS-1:0] chain_state_t[LENGTH];

  logic [63:0] expected_signature[INTERVALS];
  logic [63:0] expected_pattern_signature[INTERVALS][8];
  int patterns_of[INTERVALS];
  blh_fail_record_t records[$];
  int errors;
  int scenario;
  bit credit_enable;
  bit hold_enable;
  bit stopped_seen;
  bit dropped_seen;
  bit rerun_seen;

  `include "blh_slice_unit_common.svh"
  `include "blh_slice_unit_domains.svh"
  `include "blh_slice_unit_signatures.svh"

  // Central side: table replies, record credits and rerun grants. Like the
  // fabric, it takes nothing from the slice while rst_n is low.
  always @(posedge clk) begin
    down.table_rsp.valid <= 1'b0;
    down.ctrl.record_credit <= 1'b0;
    down.ctrl.rerun_grant <= 1'b0;
    if (rst_n && up.prefetch.valid) answer_prefetch(TABLE_LATENCY);
    if (rst_n && up.status.stopped && down.ctrl.hold) stopped_seen = 1'b1;
    if (rst_n && up.status.record_dropped) begin
      dropped_seen = 1'b1;

      // Return the credit of a record the full log gave up on
      if (!credit_enable) down.ctrl.record_credit <= 1'b1;
    end
    if (rst_n && up.status.rerun_active) rerun_seen = 1'b1;
    if (hold_enable && (cycle % 97 == 0)) down.ctrl.hold <= 1'b1;
    if (cycle % 97 == 20 + scenario) down.ctrl.hold <= 1'b0;
    if (rst_n && up.record.valid) begin
      records.push_back(up.record.record);
      if (credit_enable)
        fork
          begin
            repeat (CREDIT_LATENCY) @(posedge clk);
            down.ctrl.record_credit <= 1'b1;
          end
        join_none
    end
    if (rst_n && up.status.rerun_req && !up.status.rerun_active && !down.ctrl.rerun_grant
        && (cycle % 16 == 0)) begin
      down.ctrl.rerun_grant <= 1'b1;
    end
  end

  // Scenarios: 0 plain, 1 ratioed domains under hold, 2 log stall and drop,
  // 3 rerun over its time limit, 4 abort in mid-run
  task automatic run_scenario();
    int waited;
    int expected_records;
    logic [MAX_INTERVALS-1:0] expected_bitmap;
    blh_result_e expected_result;
    blh_slice_done_t done;
    rst_n = 1'b0;
    snap_word = '0;
    down = '0;
    records.delete();
    credit_enable = (scenario != 2);
    hold_enable = (scenario == 1);
    stopped_seen = 1'b0;
    dropped_seen = 1'b0;
    rerun_seen = 1'b0;
    for (int j = 0; j < LENGTH; j++) chain_pos[j] = '0;
    glb_cfg = '{
        rerun_limit: (scenario == 3) ? 24'd40 : 24'hFFFFFF,
        log_stall_limit: (scenario == 2) ? 16'd16 : 16'd256,
        reset_timeout: 16'hFFFF,
        quiesce_timeout: 16'hFFFF
    };

    // Run configuration
    cfg = '0;
    cfg.mode = MODE_BIST;
    cfg.diag_en = (scenario != 2);
    cfg.num_intervals_m1 = INTERVAL_W'(INTERVALS - 1);
    cfg.divider_m1 = 3'd1;
    cfg.chain_len_m1 = LEN_W'(LENGTH - 1);
    cfg.dead_pre = 4'd1;
    cfg.dead_post = 4'd1;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      cfg.pulses[domain]  = 3'(1 + domain % 2);
      cfg.stagger[domain] = 4'(domain);
      cfg.ratio[domain]   = RATIO_1;
      if (scenario == 1) begin
        cfg.ratio[domain]   = (domain == 0) ? RATIO_4 : RATIO_2;
        cfg.stagger[domain] = 4'($urandom_range(6));
      end
    end
    if (scenario == 1) begin
      cfg.divider_m1 = 3'd3;
      cfg.dead_pre   = 4'd3;
      cfg.dead_post  = 4'd0;
    end
    for (int word = 0; word < NUM_CHAINS / 32; word++) begin
      cfg.chain_mask[word*32+:32] = $urandom & $urandom & $urandom;
    end
    for (int group = 0; group < NUM_WEIGHT_GROUPS; group++) begin
      cfg.weight[group] = 4'($urandom_range(5));
    end
    patterns_of[0] = 3;
    patterns_of[1] = 2;
    patterns_of[2] = 4;
    for (int interval = 0; interval < MAX_INTERVALS; interval++) begin
      table_entries[interval] = '0;
      table_entries[interval].seed = {$urandom, $urandom};
      if (interval < INTERVALS) begin
        table_entries[interval].ctrl.patterns_m1 = PATTERN_W'(patterns_of[interval] - 1);
      end
      table_entries[interval].ctrl.tp_en = NUM_TP'(interval + 1);
      table_entries[interval].ctrl.weight_en = (interval == 1);
      table_entries[interval].ctrl.hold_threshold = (interval == 2) ? 4'd6 : 4'd0;
    end
    model_weights();
    build_expected(INTERVALS, LENGTH);
    for (int interval = 0; interval < INTERVALS; interval++) begin
      table_entries[interval].golden = (interval == 1 || (scenario == 2 && interval == 0))
          ? ~expected_signature[interval] : expected_signature[interval];
    end

    release_reset();
    $display("slice smoke: scenario %0d, snapshot and start", scenario);
    send_snapshot();
    start_run();

    waited = 0;
    while (!up.status.done.valid && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
      if (scenario == 4 && waited == 150) down.ctrl.abort_run = 1'b1;
      else down.ctrl.abort_run = 1'b0;
    end
    done = up.status.done;
    repeat (20) @(negedge clk);
    if (waited >= TIMEOUT_CYCLES) begin
      errors++;
      $display("ERROR run never ended");
    end
    $display("slice smoke: done after %0d cycles, result %0d bitmap %h overflow %b", waited,
             done.result, done.fail_bitmap, done.diag_overflow);
    expected_result  = RESULT_FAIL;
    expected_bitmap  = 16'h0002;
    expected_records = 1 + patterns_of[1];
    if (scenario == 2) begin
      expected_bitmap  = 16'h0003;
      expected_records = 2;
    end
    if (scenario == 4) begin
      expected_result = RESULT_ABORTED;
    end
    if (done.result != expected_result || (scenario != 4 && done.fail_bitmap != expected_bitmap)
        || done.diag_overflow != (scenario == 3)) begin
      errors++;
      $display("ERROR scenario %0d: result %0d bitmap %h overflow %b", scenario, done.result,
               done.fail_bitmap, done.diag_overflow);
    end
    if (scenario == 1 && !stopped_seen) begin
      errors++;
      $display("ERROR hold never reported stopped");
    end
    if (scenario == 2 && !dropped_seen) begin
      errors++;
      $display("ERROR no record dropped");
    end
    if (scenario == 3 && !rerun_seen) begin
      errors++;
      $display("ERROR no rerun");
    end

    // One interval record, then one pattern record per pattern of interval 1
    if (scenario != 4 && (scenario == 3 ? records.size() > expected_records
                          : records.size() != expected_records)) begin
      errors++;
      $display("ERROR %0d records, expected %0d", records.size(), expected_records);
    end
    foreach (records[index]) begin
      blh_fail_record_t record;
      int interval;
      record   = records[index];
      interval = (scenario == 2) ? index : 1;
      $display("slice smoke: record kind %0d interval %0d pattern %0d actual %h", record.kind,
               record.interval, record.pattern, record.actual);
      if (scenario == 4) continue;
      if (index == 0 || scenario == 2) begin
        if (record.kind != RECORD_INTERVAL || record.interval != interval
            || record.actual != expected_signature[interval]
            || record.expected != table_entries[interval].golden) begin
          errors++;
          $display("ERROR interval record wrong");
        end
      end else begin
        if (record.kind != RECORD_PATTERN || record.interval != 1
            || int'(record.pattern) != index - 1
            || record.actual != expected_pattern_signature[1][index-1] || record.expected != 0) begin
          errors++;
          $display("ERROR pattern record wrong, expected %h",
                   expected_pattern_signature[1][index-1]);
        end
      end
    end
    if (scan_en || clamp || reset_req || quiesce_req || cg_en != '1 || scan_in != '0) begin
      errors++;
      $display("ERROR partition not back at mission values");
    end

  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    set_domain_masks();
    // The ratioed run goes last, so a window fault there leaves the others checked
    foreach (SCENARIO_ORDER[index]) begin
      scenario = SCENARIO_ORDER[index];
      run_scenario();
    end
    if (errors == 0) begin
      $display("PASS blh_slice_smoke_tb");
      $finish;
    end else begin
      $display("FAIL blh_slice_smoke_tb");
      $fatal(1);
    end
  end

endmodule
