// Top-level environment

class blh_top_env;
  localparam int unsigned PARTS = blh_build_pkg::NUM_PARTITIONS;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;
  localparam int unsigned GROUPS = blh_pkg::NUM_GROUPS;

  virtual blh_part_if part_vif;
  blh_apb_agent apb;
  blh_tap_agent tap;
  blh_sm_agent sm;
  blh_ate_agent ate;
  blh_top_scoreboard scoreboard;

  int unsigned counters_seen;

  // Cycles that the end of a test waits for open runs and reports
  localparam int unsigned END_DRAIN_LIMIT = 20000;

  function new(virtual blh_apb_if apb_vif, virtual blh_tap_if tap_vif, virtual blh_sm_if sm_vif,
               virtual blh_ate_if ate_vif, virtual blh_part_if part_vif);
    this.part_vif = part_vif;
    apb = new(apb_vif);
    tap = new(tap_vif);
    sm = new(sm_vif);
    sm.attach(apb_vif, tap_vif, part_vif);
    ate = new(ate_vif);
    scoreboard = new(part_vif);
  endfunction

  task wait_cycles(int unsigned count);
    repeat (count) @(negedge part_vif.clk);
  endtask

  function longint unsigned cycle();
    return part_vif.cycle;
  endfunction

  // Power on with every partition idle and in service
  task power_on();
    // Drive the agents' pins first. Random start values on the TAP pins can
    // give a tck edge with trst_n high in the picosecond before por_n falls.
    apb.reset();
    tap.init();
    sm.init();
    ate.init();

    // Give both resets a falling edge, because a reset that is low from time
    // zero has none and leaves the asynchronously reset flops at their
    // random start values until the first clock edge
    part_vif.por_n = 1'b1;
    part_vif.rst_n = 1'b1;
    #1;
    part_vif.por_n = 1'b0;
    part_vif.rst_n = 1'b0;
    for (int unsigned p = 0; p < PARTS; p++) begin
      blh_tb_part_knobs_t knobs;
      knobs = default_knobs(4);
      knobs.traffic_seed = 32'h1357_9bdf ^ (32'h9e37_79b9 * (p + 1));
      part_vif.knobs[p] = knobs;
      part_vif.ratio[p] = '0;
      part_vif.cfg_active[p] = 1'b0;
      part_vif.cfg_strict[p] = 1'b0;
      part_vif.cfg_stop[p] = 1'b0;
      part_vif.timing_cfg[p] = '0;
    end
    fork
      sm.run();
      sm.count();
      ate.run();
      scoreboard.run();
    join_none
    wait_cycles(10);
    part_vif.por_n = 1'b1;
    wait_cycles(3);
    part_vif.rst_n = 1'b1;

    // Wait past the thaw, at most 9 cycles after the rise up to two reach
    // stages and 7 + S beyond, so that the first access meets no freeze
    wait_cycles(((blh_pkg::FABRIC_STAGES > 2) ? 7 + blh_pkg::FABRIC_STAGES : 9) + 3);
  endtask

  // Write every window register of a run's configuration
  task program_config(blh_top_run run);
    int unsigned offsets[$];
    run.cfg.reg_offsets(offsets);
    foreach (offsets[i]) begin
      apb.write(blh_top_regs::window(run.partition, offsets[i]), run.cfg.reg_word(offsets[i]));
    end
  endtask

  // Write one table entry as five parts, the control part last
  task write_entry(int unsigned p, int unsigned k, blh_interval_entry entry, bit use_tap = 0);
    for (int unsigned offset = 0; offset <= 'h10; offset += 4) begin
      if (use_tap) tap.write(blh_top_regs::table_part(p, k, offset), entry.part_word(offset));
      else apb.write(blh_top_regs::table_part(p, k, offset), entry.part_word(offset));
    end
  endtask

  task program_table(blh_top_run run);
    foreach (run.entries[k]) write_entry(run.partition, k, run.entries[k]);
    apb.write(blh_top_regs::window(run.partition, blh_top_regs::EXPECTED_CRC), run.expected_crc);
  endtask

  // Read the configuration and table back
  task check_programmed(blh_top_run run);
    int unsigned offsets[$];
    run.cfg.reg_offsets(offsets);
    foreach (offsets[i]) begin
      apb.read_check(blh_top_regs::window(run.partition, offsets[i]), run.cfg.reg_word(offsets[i]),
                     '1, "window register");
    end
    foreach (run.entries[k]) begin
      for (int unsigned offset = 0; offset <= 'h10; offset += 4) begin
        apb.read_check(blh_top_regs::table_part(run.partition, k, offset), run.entries[k].part_word(
                       offset), '1, "table part");
      end
    end
    apb.read_check(blh_top_regs::window(run.partition, blh_top_regs::EXPECTED_CRC),
                   run.expected_crc, '1, "EXPECTED_CRC");
  endtask

  // Set the partition up to match the run and arm the checkers
  task arm(blh_top_run run, bit strict = 1, bit keep_unloads = 0);
    blh_tb_part_knobs_t knobs;
    int unsigned p = run.partition;
    knobs = part_vif.knobs[p];
    run.apply_knobs(knobs);
    part_vif.knobs[p] = knobs;
    for (int unsigned d = 0; d < DOMAINS; d++) part_vif.ratio[p][d] = 2'(run.cfg.ratio_code[d]);
    part_vif.timing_cfg[p] = run.timing();
    part_vif.cfg_strict[p] = strict;
    part_vif.cfg_stop[p]   = 1'b0;
    part_vif.cfg_active[p] = 1'b1;
    scoreboard.divider[p]  = run.cfg.divider;
    scoreboard.expect_run(p, run.model, keep_unloads);
  endtask

  function void disarm(int unsigned p);
    part_vif.cfg_active[p] = 1'b0;
    void'(scoreboard.stop(p));
  endfunction

  // Wait for the next sm_done of a partition
  task wait_done(int unsigned p, int unsigned limit, output blh_top_done_t item, output bit seen);
    int unsigned count = 0;
    seen = 0;
    while (count < limit) begin
      if (sm.take_done(p, item)) begin
        seen = 1;
        return;
      end
      wait_cycles(1);
      count++;
    end
    blh_top_log::error($sformatf(
                       "partition %0d: no sm_done within %0d cycles; ports quiesce %b/%b clamp %b scan_en %b reset %b/%b cg_en %b",
                       p,
                       limit,
                       part_vif.quiesce_req[p],
                       part_vif.quiesce_ack[p],
                       part_vif.clamp[p],
                       part_vif.scan_en[p],
                       part_vif.reset_req[p],
                       part_vif.reset_done[p],
                       part_vif.cg_en[p]
                       ));
    begin
      bit [31:0] word;
      apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), word);
      blh_top_log::info($sformatf("partition %0d STATUS %h", p, word));
      apb.read(blh_top_regs::PENDING, word);
      blh_top_log::info($sformatf("PENDING %h", word));
      apb.read(blh_top_regs::RUNNING, word);
      blh_top_log::info($sformatf("RUNNING %h", word));
    end
  endtask

  // Wait until the partition is back in mission mode
  task wait_released(int unsigned p, int unsigned limit = 4000);
    int unsigned count = 0;
    while (count < limit) begin
      if (part_vif.in_service[p] && !part_vif.quiesce_req[p] && !part_vif.quiesce_ack[p] &&
          !part_vif.clamp[p] && !part_vif.reset_req[p])
        return;
      wait_cycles(1);
      count++;
    end
    blh_top_log::error($sformatf("partition %0d not back in service within %0d cycles", p, limit));
  endtask

  // Wait for a fault report of a partition
  task wait_report(int unsigned p, int unsigned limit, output blh_top_report_t item,
                   output bit seen);
    int unsigned count = 0;
    seen = 0;
    while (count < limit) begin
      if (sm.take_report(p, item)) begin
        seen = 1;
        return;
      end
      wait_cycles(1);
      count++;
    end
  endtask

  // Check RESULT, the fault report and the fail log of a finished BIST run
  task check_outcome(blh_top_run run, int unsigned result, bit check_log = 1);
    bit [31:0] word;
    blh_top_report_t report;
    bit seen;
    int unsigned p = run.partition;
    bit [15:0] bitmap = (result == MODEL_PASS || result == MODEL_FAIL) ? run.model.fail_bitmap : '0;

    // Check RESULT
    apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
    blh_top_log::check($sformatf("partition %0d RESULT.result", p), word[3:0], result);
    blh_top_log::check($sformatf("partition %0d RESULT.bitmap", p), word[31:16], bitmap);
    blh_top_log::check($sformatf("partition %0d RESULT.diag_overflow", p), word[4], 0);

    // Check the fault report
    wait_report(p, (result == MODEL_PASS) ? 200 : 4000, report, seen);
    if (result == MODEL_PASS && seen) begin
      blh_top_log::error($sformatf(
                         "partition %0d: fault report code %0d after a PASS", p, report.code));
    end
    if (result != MODEL_PASS) begin
      if (!seen) begin
        blh_top_log::error($sformatf("partition %0d: no fault report for result %0d", p, result));
      end else begin
        blh_top_log::check($sformatf("partition %0d fault code", p), report.code, result);
        blh_top_log::check($sformatf("partition %0d fault interval", p), report.interval,
                           (result == MODEL_FAIL) ? run.model.lowest_fail() : 0);
      end
    end
    if (check_log && (result == MODEL_PASS || result == MODEL_FAIL)) check_fail_log(run);
  endtask

  // Read the fail log and compare it with the model's records
  task check_fail_log(blh_top_run run);
    bit [31:0] info;
    bit [31:0] word[4];
    int unsigned count = 0;
    forever begin
      apb.read(blh_top_regs::FAILLOG_INFO, info);
      if (!info[31]) break;
      apb.read(blh_top_regs::FAILLOG_EXP_LO, word[0]);
      apb.read(blh_top_regs::FAILLOG_EXP_HI, word[1]);
      apb.read(blh_top_regs::FAILLOG_ACT_LO, word[2]);
      apb.read(blh_top_regs::FAILLOG_ACT_HI, word[3]);
      if (count >= run.model.records.size()) begin
        blh_top_log::error($sformatf(
                           "fail log record %0d beyond the model's %0d: info %h",
                           count,
                           run.model.records.size(),
                           info
                           ));
      end else begin
        blh_model_record_t record = run.model.records[count];
        bit [63:0] expected_sig = {word[1], word[0]};
        bit [63:0] actual_sig = {word[3], word[2]};
        string what = $sformatf("fail log record %0d", count);
        blh_top_log::check({what, " kind"}, info[30], record.kind);
        blh_top_log::check({what, " partition"}, info[27:24], record.partition);
        blh_top_log::check({what, " interval"}, info[19:16], record.interval);
        blh_top_log::check({what, " pattern"}, info[11:0], record.kind ? record.pattern : 0);
        blh_top_log::check({what, " expected"}, expected_sig, record.expected);
        blh_top_log::check({what, " actual (known bits)"}, actual_sig & ~record.actual_unknown,
                           record.actual & ~record.actual_unknown);
        blh_top_log::info($sformatf(
                          "%s: kind %0d interval %0d pattern %0d actual %h",
                          what,
                          info[30],
                          info[19:16],
                          info[11:0],
                          actual_sig
                          ));
      end
      apb.write(blh_top_regs::FAILLOG_POP, 1);
      count++;
      if (count > 64) break;
    end
    if (count != run.model.records.size()) begin
      blh_top_log::error(
          $sformatf("fail log held %0d records, model expects %0d", count, run.model.records.size()
          ));
    end
  endtask

  // Start a programmed BIST run from the safety manager and check it to the end
  task run_and_check(blh_top_run run, int unsigned limit = 400000, bit strict = 1,
                     bit keep_unloads = 0, bit from_software = 0);
    blh_top_done_t done;
    bit seen;
    int unsigned result;
    int unsigned p = run.partition;
    result = run.model.outcome(run.expected_crc);
    arm(run, strict, keep_unloads);
    blh_top_log::info($sformatf(
                      "partition %0d: length %0d divider %0d dead %0d/%0d pulses %p stagger %p ratio codes %p",
                      p,
                      run.cfg.chain_length,
                      run.cfg.divider,
                      run.cfg.dead_pre,
                      run.cfg.dead_post,
                      run.cfg.pulses,
                      run.cfg.stagger,
                      run.cfg.ratio_code
                      ));
    blh_top_log::info($sformatf(
                      "partition %0d: run of %0d intervals, %0d patterns, expect result %0d",
                      p,
                      run.cfg.intervals,
                      run.total_patterns(),
                      result
                      ));
    if (from_software) apb.write(blh_top_regs::CMD_START, 32'h1 << p);
    else sm.request(p);
    wait_done(p, limit, done, seen);
    if (seen) begin
      blh_top_log::check($sformatf("partition %0d sm_result", p), done.result, result);
      wait_released(p);
      scoreboard.check_complete(p);
    end
    disarm(p);
    check_outcome(run, result);
    check_counters();
  endtask

  // Check that every request still open at the end is pending or running
  task check_ends();
    bit [31:0] pending;
    bit [31:0] running;
    bit strict = apb.strict_waits;
    sm.count_finish(END_DRAIN_LIMIT);
    if (part_vif.por_n !== 1'b1 || part_vif.rst_n !== 1'b1) return;
    apb.strict_waits = 0;
    apb.read(blh_top_regs::PENDING, pending);
    apb.read(blh_top_regs::RUNNING, running);
    apb.strict_waits = strict;
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (sm.request_waits[p] && !pending[p] && !running[p]) begin
        blh_top_log::error($sformatf(
                           "run-end count: partition %0d: the request in cycle %0d neither ended nor is pending or running",
                           p,
                           sm.last_request[p]
                           ));
      end
    end
  endtask

  // Report the partition and checker counters when they grow
  function void check_counters();
    int unsigned total = partition_errors();
    if (total != counters_seen) begin
      for (int unsigned p = 0; p < PARTS; p++) begin
        int unsigned sum = part_vif.mission_errors[p] + part_vif.neighbour_errors[p] +
            part_vif.protocol_errors[p] + part_vif.select_errors[p] +
            part_vif.reentry_errors[p] + part_vif.timing_errors[p];
        if (sum != 0) begin
          blh_top_log::error($sformatf(
                             "partition %0d counters: mission %0d neighbour %0d protocol %0d select %0d reentry %0d timing %0d",
                             p,
                             part_vif.mission_errors[p],
                             part_vif.neighbour_errors[p],
                             part_vif.protocol_errors[p],
                             part_vif.select_errors[p],
                             part_vif.reentry_errors[p],
                             part_vif.timing_errors[p]
                             ));
        end
      end
      counters_seen = total;
    end
  endfunction

  function int unsigned partition_errors();
    partition_errors = 0;
    for (int unsigned p = 0; p < PARTS; p++) begin
      partition_errors += part_vif.mission_errors[p] + part_vif.neighbour_errors[p] +
          part_vif.protocol_errors[p] + part_vif.select_errors[p] + part_vif.reentry_errors[p] +
          part_vif.timing_errors[p];
    end
  endfunction

  function int unsigned total_errors();
    return blh_top_log::errors + partition_errors();
  endfunction
endclass
