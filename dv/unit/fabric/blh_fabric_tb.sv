// Slice fabric unit testbench

module blh_fabric_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;

  localparam int unsigned P = NUM_PARTITIONS;
  localparam int unsigned G = NUM_GROUPS;
  localparam int unsigned TABLE_LATENCY = 3;
  localparam int unsigned DRAIN_LIMIT = 5000;
  // Cycles from a central input to the slice model, and back
  localparam int unsigned ONE_WAY = FABRIC_PORT_STAGES + FABRIC_STAGES;
  // A slice still sees words for two crossings after its run ends
  localparam int unsigned ATE_STALE_CYCLES = 2 * ONE_WAY + 2;
  // Testbench bounds on a run's first input word once nothing holds it, and
  // on a whole paced run
  localparam int unsigned ATE_START_LIMIT = 4 * FABRIC_ROUND_TRIP;
  localparam int unsigned ATE_RUN_LIMIT = 20000;

  logic clk;
  logic por_n;
  logic rst_n;
  logic phase_ref;
  logic fabric_reach_phase_ref;
  blh_slice_ctrl_t [P-1:0] sched_fabric_ctrl;
  logic [P-1:0] diag_fabric_rerun_grant;
  blh_snap_word_t access_fabric_snap_word;
  blh_glb_cfg_t access_fabric_glb_cfg;
  blh_ate_owner_t [G-1:0] access_fabric_ate_owner;
  blh_table_req_t fabric_access_table_req;
  logic access_fabric_table_credit;
  blh_table_rsp_t access_fabric_table_rsp;
  blh_slice_status_t [P-1:0] fabric_central_status;
  blh_record_msg_t fabric_diag_record;
  logic diag_fabric_record_credit;
  logic [G-1:0] ate_in_valid;
  logic [G-1:0] ate_in_ready;
  logic [G-1:0][GROUP_W-1:0] ate_in_data;
  logic [G-1:0] ate_out_valid;
  logic [G-1:0] ate_out_ready;
  logic [G-1:0][GROUP_W-1:0] ate_out_data;
  blh_slice_down_t [P-1:0] fabric_reach_down;
  blh_slice_up_t [P-1:0] reach_fabric_up;
  blh_snap_word_t fabric_reach_snap_word;
  blh_glb_cfg_t fabric_reach_glb_cfg;
  logic [P-1:0] reset_reach_guard_freeze;
  blh_slice_down_t [P-1:0] reach_slice_down;
  blh_slice_up_t [P-1:0] slice_reach_up;
  blh_snap_word_t [P-1:0] reach_slice_snap_word;
  blh_glb_cfg_t [P-1:0] reach_slice_glb_cfg;
  logic [P-1:0] reach_slice_phase_ref;
  logic [P-1:0] reach_slice_guard_freeze;

  blh_fabric dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .phase_ref                 (phase_ref),
      .sched_fabric_ctrl         (sched_fabric_ctrl),
      .diag_fabric_rerun_grant   (diag_fabric_rerun_grant),
      .access_fabric_snap_word   (access_fabric_snap_word),
      .access_fabric_glb_cfg     (access_fabric_glb_cfg),
      .access_fabric_ate_owner   (access_fabric_ate_owner),
      .fabric_access_table_req   (fabric_access_table_req),
      .access_fabric_table_credit(access_fabric_table_credit),
      .access_fabric_table_rsp   (access_fabric_table_rsp),
      .fabric_central_status     (fabric_central_status),
      .fabric_diag_record        (fabric_diag_record),
      .diag_fabric_record_credit (diag_fabric_record_credit),
      .ate_in_valid              (ate_in_valid),
      .ate_in_ready              (ate_in_ready),
      .ate_in_data               (ate_in_data),
      .ate_out_valid             (ate_out_valid),
      .ate_out_ready             (ate_out_ready),
      .ate_out_data              (ate_out_data),
      .fabric_slice_down         (fabric_reach_down),
      .slice_fabric_up           (reach_fabric_up),
      .fabric_slice_snap_word    (fabric_reach_snap_word),
      .fabric_slice_glb_cfg      (fabric_reach_glb_cfg),
      .fabric_slice_phase_ref    (fabric_reach_phase_ref)
  );

  // Reach stages between the fabric and each slice model, as the top level
  // places them
  for (genvar p = 0; p < P; p++) begin : g_reach
    blh_reach_stage u_reach (
        .clk                     (clk),
        .por_n                   (por_n),
        .rst_n                   (rst_n),
        .fabric_reach_down       (fabric_reach_down[p]),
        .reach_slice_down        (reach_slice_down[p]),
        .fabric_reach_snap_word  (fabric_reach_snap_word),
        .reach_slice_snap_word   (reach_slice_snap_word[p]),
        .fabric_reach_glb_cfg    (fabric_reach_glb_cfg),
        .reach_slice_glb_cfg     (reach_slice_glb_cfg[p]),
        .fabric_reach_phase_ref  (fabric_reach_phase_ref),
        .reach_slice_phase_ref   (reach_slice_phase_ref[p]),
        .reset_reach_guard_freeze(reset_reach_guard_freeze[p]),
        .reach_slice_guard_freeze(reach_slice_guard_freeze[p]),
        .slice_reach_up          (slice_reach_up[p]),
        .reach_fabric_up         (reach_fabric_up[p])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int cycle = 0;

  function automatic void error(input string text);
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Traffic switches and rates, in percent
  bit record_on = 0;
  bit prefetch_on = 0;
  bit ate_in_on = 0;
  bit ate_out_on = 0;
  bit ctrl_on = 0;
  int record_rate = 30;
  int diag_ready_rate = 50;
  int table_ready_rate = 100;
  int prefetch_delay_max = 0;
  int ate_valid_rate = 70;
  int ate_ready_rate = 70;
  int slice_take_rate = 70;
  int slice_send_rate = 70;

  // Slice models
  bit [P-1:0] record_credit;
  int record_seq[P];
  blh_fail_record_t record_expected[P][$];
  int records_sent[P];
  int records_taken[P];
  bit [P-1:0] prefetch_waiting;
  int prefetch_entry[P];
  int prefetch_delay[P];
  int prefetch_issue_cycle[P];
  int prefetch_grants[P];
  int prefetch_worst_wait = 0;
  bit [P-1:0] ate_active;
  bit [P-1:0] ate_busy;
  int ate_base[P];
  int ate_count_log2[P];
  int ate_buffered[P];
  int ate_out_credit[P];
  int ate_words_in[P];
  int ate_words_out[P];
  int ate_idle_cycles[P];
  int ate_discarded[P];
  bit [P-1:0] ate_first_seen;
  logic [NUM_CHANNELS-1:0] ate_first_word[P];
  int ate_first_in_cycle[P];
  int ate_run_serial[P];
  bit [P-1:0] ate_paced;
  int ate_quota[P];
  int ate_left_cycles[P][$];

  // Output words still queued or gone less than one crossing ago, by send order
  typedef struct packed {
    int slice;
    int run;
    int base;
    int count_log2;
    int beats_left;
    int left_cycle;
  } ate_word_t;

  ate_word_t ate_words[int];
  int ate_word_next;

  // Tester and central models
  logic [7:0] group_sent[G][$];
  logic [7:0] group_expected[G][$];
  int group_word_id[G][$];
  int group_beats_out[G];
  bit [G-1:0] in_offer_valid;
  bit [G-1:0] in_offer_taken;
  logic [G-1:0][7:0] in_offer_data;
  bit [G-1:0] group_counted;
  bit [G-1:0] group_silent;
  logic [1:0] group_tag[G];
  int group_seq[G];
  blh_table_rsp_t table_pending[$];
  blh_table_req_t table_queue[$];
  int log_fill;
  int table_due[$];
  blh_slice_ctrl_t ctrl_history[$];
  blh_snap_word_t snap_history[$];
  blh_slice_status_t [P-1:0] status_history[$];

  function automatic logic [MISR_W-1:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic blh_table_entry_t table_data(input int partition, input int entry);
    blh_table_entry_t data;
    data = '0;
    data.seed = {32'(partition), 32'(entry) ^ 32'h5A5A_0000};
    data.golden = ~data.seed;
    data.ctrl.patterns_m1 = PATTERN_W'(entry * 3 + partition);
    return data;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Drive and check everything on the falling edge, where every fabric
  // output has settled
  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Hold the models in their reset state
    end else begin
      step_central_checks();
      step_diag();
      step_access();
      step_slices();
      step_tester();
    end
  end

  // The phase reference crosses the fabric in exactly FABRIC_PORT_STAGES
  logic ref_history[$];

  always @(negedge clk) begin
    logic next_ref;
    if (!rst_n) begin
      ref_history.delete();
    end else if (ref_history.size() >= FABRIC_PORT_STAGES &&
                 fabric_reach_phase_ref !== ref_history.pop_front()) begin
      error("phase reference not delivered");
    end
    next_ref = chance(25);
    phase_ref <= next_ref;
    if (rst_n) ref_history.push_back(next_ref);
  end

  // Reach stages delay every bus by exactly FABRIC_STAGES and show reset
  // values until the first word has come through. The freeze stages set
  // only on power-on reset. The freeze is held ahead of every warm reset, as
  // the reset controller holds it.
  typedef struct packed {
    blh_slice_down_t down;
    blh_snap_word_t snap_word;
    blh_glb_cfg_t glb_cfg;
    logic phase_ref;
  } reach_down_t;

  localparam reach_down_t REACH_DOWN_RESET = '0;

  reach_down_t [P-1:0] reach_down_history[$];
  blh_slice_up_t [P-1:0] reach_up_history[$];
  logic [P-1:0] freeze_history[$];
  bit freeze_force = 1'b0;
  int warm_high_cycles = 0;
  int por_high_cycles = 0;
  int reach_checks = 0;
  int freeze_changes = 0;

  always @(negedge clk) begin
    reach_down_t [P-1:0] down_in;
    reach_down_t [P-1:0] down_out;
    logic [P-1:0] freeze_expected;

    // Record the inputs. The fabric's flops drive the down side, so the
    // stages take its value at the next edge, and the test drives the up side
    // and the freeze, so the stages took theirs at the last one.
    for (int p = 0; p < P; p++) begin
      down_in[p] = '{
          down: fabric_reach_down[p],
          snap_word: fabric_reach_snap_word,
          glb_cfg: fabric_reach_glb_cfg,
          phase_ref: fabric_reach_phase_ref
      };
      down_out[p] = '{
          down: reach_slice_down[p],
          snap_word: reach_slice_snap_word[p],
          glb_cfg: reach_slice_glb_cfg[p],
          phase_ref: reach_slice_phase_ref[p]
      };
    end
    reach_up_history.push_back(slice_reach_up);
    freeze_history.push_back(reset_reach_guard_freeze);
    if (reach_up_history.size() > FABRIC_STAGES) begin
      void'(reach_up_history.pop_front());
      void'(freeze_history.pop_front());
    end
    warm_high_cycles = rst_n ? warm_high_cycles + 1 : 0;
    por_high_cycles  = por_n ? por_high_cycles + 1 : 0;

    // Compare the far side of every stage
    for (int p = 0; p < P; p++) begin
      if (warm_high_cycles >= FABRIC_STAGES) begin
        if (down_out[p] != reach_down_history[0][p])
          error($sformatf("slice %0d: down buses not delayed by %0d reach stages", p, FABRIC_STAGES
                ));
        if (reach_fabric_up[p] != reach_up_history[0][p])
          error($sformatf("slice %0d: up bus not delayed by %0d reach stages", p, FABRIC_STAGES));
        reach_checks++;
      end else begin
        if (down_out[p] != REACH_DOWN_RESET)
          error($sformatf("slice %0d: down reach stage not at its reset value", p));
        if (reach_fabric_up[p] != SLICE_UP_RESET)
          error($sformatf("slice %0d: up reach stage not guarded and recovering", p));
      end
    end
    freeze_expected = (por_high_cycles >= FABRIC_STAGES) ? freeze_history[0] : '1;
    if (reach_slice_guard_freeze !== freeze_expected)
      error($sformatf(
            "guard freeze %b after the reach stages, expected %b",
            reach_slice_guard_freeze,
            freeze_expected
            ));
    reach_down_history.push_back(down_in);
    if (reach_down_history.size() > FABRIC_STAGES) void'(reach_down_history.pop_front());

    // Change the freeze now and then
    if (freeze_force) begin
      reset_reach_guard_freeze <= '1;
    end else if (chance(20)) begin
      reset_reach_guard_freeze <= P'($urandom);
      freeze_changes++;
    end
  end

  // Controls and snapshot words cross the fabric in exactly
  // FABRIC_PORT_STAGES, and status reaches the central units ONE_WAY cycles
  // after the slice model sent it
  task automatic step_central_checks();
    blh_slice_ctrl_t expected_ctrl;
    blh_snap_word_t expected_snap;
    blh_slice_status_t [P-1:0] expected_status;
    if (ctrl_history.size() >= FABRIC_PORT_STAGES * P) begin
      for (int p = 0; p < P; p++) begin
        expected_ctrl = ctrl_history.pop_front();
        if (fabric_reach_down[p].ctrl.start != expected_ctrl.start ||
            fabric_reach_down[p].ctrl.abort_run != expected_ctrl.abort_run ||
            fabric_reach_down[p].ctrl.abort_budget != expected_ctrl.abort_budget ||
            fabric_reach_down[p].ctrl.recover != expected_ctrl.recover ||
            fabric_reach_down[p].ctrl.hold != expected_ctrl.hold ||
            fabric_reach_down[p].ctrl.rerun_grant != expected_ctrl.rerun_grant)
          error($sformatf("slice %0d: control not delivered after %0d stages", p, FABRIC_PORT_STAGES
                ));
      end
    end
    if (snap_history.size() >= FABRIC_PORT_STAGES) begin
      expected_snap = snap_history.pop_front();
      if (fabric_reach_snap_word != expected_snap) error("snapshot word not delivered in order");
    end
    if (status_history.size() >= ONE_WAY) begin
      expected_status = status_history.pop_front();
      if (fabric_central_status != expected_status) error("status not delivered");
    end

    // Offer new central inputs
    for (int p = 0; p < P; p++) begin
      blh_slice_ctrl_t value;
      value = '0;
      if (ctrl_on) begin
        value.start = chance(5);
        value.abort_run = chance(5);
        value.abort_budget = chance(50);
        value.recover = chance(5);
        value.hold = chance(50);
        value.rerun_grant = chance(5);
      end
      sched_fabric_ctrl[p] <= value;
      sched_fabric_ctrl[p].rerun_grant <= 1'b0;
      diag_fabric_rerun_grant[p] <= value.rerun_grant;
      ctrl_history.push_back(value);
    end
    begin
      blh_snap_word_t word;
      word = '0;
      if (ctrl_on && chance(30)) begin
        word = '{
            valid: 1'b1,
            partition: PART_W'($urandom),
            index: RUN_CFG_IDX_W'($urandom),
            data: $urandom
        };
      end
      access_fabric_snap_word <= word;
      snap_history.push_back(word);
    end
  endtask

  // Diag takes every record into its log and returns a credit as software
  // drains one at a random rate. A record sent without a free entry is an
  // error.
  task automatic step_diag();
    bit drain;
    drain = (log_fill != 0) && chance(diag_ready_rate);
    diag_fabric_record_credit <= drain;
    if (drain) log_fill--;
    if (fabric_diag_record.valid) begin
      int source;
      blh_fail_record_t expected;
      source = int'(fabric_diag_record.record.partition);
      if (log_fill == LOG_DEPTH) error("record sent while the log was full");
      log_fill++;
      if (record_expected[source].size() == 0) begin
        error($sformatf("record from slice %0d that was never sent", source));
      end else begin
        expected = record_expected[source].pop_front();
        if (fabric_diag_record.record != expected)
          error($sformatf("slice %0d: record out of order or corrupted", source));
        records_taken[source]++;
      end
    end
  endtask

  // Access queues table reads, takes one from its queue at a random rate,
  // returns a credit for it and replies after a fixed latency
  task automatic step_access();
    bit take;
    take = (table_queue.size() != 0) && chance(table_ready_rate);
    access_fabric_table_credit <= take;
    access_fabric_table_rsp <= '0;
    if (table_due.size() != 0 && table_due[0] <= cycle) begin
      void'(table_due.pop_front());
      access_fabric_table_rsp <= table_pending.pop_front();
    end
    if (take) begin
      blh_table_req_t request;
      int partition;
      request   = table_queue.pop_front();
      partition = int'(request.partition);
      prefetch_grants[partition]++;
      table_pending.push_back('{valid: 1'b1, partition: request.partition, entry: request.entry,
                              data: table_data(partition, int'(request.entry))});
      table_due.push_back(cycle + TABLE_LATENCY);
    end
    if (fabric_access_table_req.valid) begin
      if (table_queue.size() == TABLE_REQ_DEPTH)
        error("table request sent while the queue was full");
      table_queue.push_back(fabric_access_table_req);
    end
  endtask

  // Slices send records, prefetches and ATE words, and take what arrives
  task automatic step_slices();
    blh_slice_up_t [P-1:0] up;
    for (int p = 0; p < P; p++) begin
      blh_slice_down_t down;
      bit shift;
      down  = reach_slice_down[p];
      up[p] = '0;

      // Record credit comes back once Diag has the record
      if (down.ctrl.record_credit) begin
        if (record_credit[p]) error($sformatf("slice %0d: second record credit", p));
        record_credit[p] = 1'b1;
      end
      if (record_on && record_credit[p] && chance(record_rate)) begin
        blh_fail_record_t record;
        record.kind = blh_record_kind_e'(record_seq[p] & 1);
        record.partition = PART_W'(p);
        record.interval = INTERVAL_W'(record_seq[p]);
        record.pattern = PATTERN_W'(record_seq[p] >> 4);
        record.expected = random64();
        record.actual = random64();
        record_seq[p]++;
        records_sent[p]++;
        record_expected[p].push_back(record);
        record_credit[p] = 1'b0;
        up[p].record = '{valid: 1'b1, record: record};
      end

      // Table replies reach only their own slice
      if (down.table_rsp.valid) begin
        if (!prefetch_waiting[p] || int'(down.table_rsp.entry) != prefetch_entry[p] ||
            int'(down.table_rsp.partition) != p ||
            down.table_rsp.data != table_data(
                p, prefetch_entry[p]
            ))
          error($sformatf("slice %0d: wrong table reply", p));
        prefetch_waiting[p] = 1'b0;
        prefetch_delay[p]   = $urandom_range(prefetch_delay_max);
      end
      if (prefetch_on && !prefetch_waiting[p]) begin
        if (prefetch_delay[p] > 0) begin
          prefetch_delay[p]--;
        end else begin
          prefetch_waiting[p] = 1'b1;
          prefetch_entry[p] = $urandom_range(MAX_INTERVALS - 1);
          prefetch_issue_cycle[p] = cycle;
          up[p].prefetch = '{valid: 1'b1, entry: INTERVAL_W'(prefetch_entry[p])};
        end
      end

      // ATE input words match the beats taken at the owned groups. Words
      // that arrive after the run has ended are dropped, as the slice does.
      if (ate_active[p]) ate_idle_cycles[p] = 0;
      else ate_idle_cycles[p]++;
      if (down.ate_in.valid) begin
        if (!ate_active[p] && ate_idle_cycles[p] > int'(ATE_STALE_CYCLES))
          error($sformatf("slice %0d: ATE word %0d cycles after its run", p, ate_idle_cycles[p]));
        if (ate_busy[p]) ate_input_hold_check(p);
        if (!ate_active[p]) ate_discarded[p]++;
        else if (!ate_first_seen[p]) begin
          ate_first_seen[p] = 1'b1;
          ate_first_word[p] = down.ate_in.data;
          ate_first_in_cycle[p] = cycle;
        end
        for (int j = 0; j < (1 << ate_count_log2[p]); j++) begin
          int group;
          group = ate_base[p] + j;
          if (group_sent[group].size() == 0) begin
            error($sformatf("slice %0d: ATE word without a beat on group %0d", p, group));
          end else if (down.ate_in.data[j*8+:8] != group_sent[group].pop_front()) begin
            error($sformatf("slice %0d: ATE word lane %0d wrong", p, j));
          end
        end
        ate_buffered[p]++;
        ate_words_in[p]++;
        if (ate_buffered[p] > int'(ATE_FIFO_DEPTH))
          error($sformatf("slice %0d: more ATE words than credits", p));
      end

      // Count output credits. The k-th credit must follow the k-th of the
      // slice's own words to leave every group by at least one crossing.
      if (down.ate_out_credit) begin
        int left_cycle;
        ate_out_credit[p]++;
        if (ate_out_credit[p] > int'(ATE_FIFO_DEPTH))
          error($sformatf("slice %0d: ATE output credit above the limit", p));
        if (ate_left_cycles[p].size() == 0) begin
          error($sformatf("slice %0d: ATE output credit while none of its words has left", p));
        end else begin
          left_cycle = ate_left_cycles[p].pop_front();
          if (cycle < left_cycle + int'(ONE_WAY))
            error($sformatf(
                  "slice %0d: ATE output credit %0d cycles after its word left, %0d at the least",
                  p,
                  cycle - left_cycle,
                  ONE_WAY
                  ));
        end
      end

      // Take buffered input words. A paced slice shifts only with output room
      // and sends one output word with every shift, as an unload does.
      shift = 1'b0;
      if (ate_buffered[p] > 0) begin
        if (!ate_active[p]) shift = 1'b1;
        else if (!ate_paced[p]) shift = chance(slice_take_rate);
        else
          shift = ate_out_on && ate_out_credit[p] > 0 && ate_quota[p] > 0 && chance(
              slice_take_rate
          );
      end
      if (shift) begin
        ate_buffered[p]--;
        up[p].ate_in_credit = 1'b1;
      end

      // ATE output words go out with a credit each
      if (ate_paced[p] ? (shift && ate_active[p]) :
          (ate_out_on && ate_active[p] && ate_out_credit[p] > 0 && chance(
              slice_send_rate
          ))) begin
        logic [NUM_CHANNELS-1:0] word;
        for (int k = 0; k < NUM_CHANNELS / 8; k++) word[k*8+:8] = 8'($urandom);
        for (int j = 0; j < (1 << ate_count_log2[p]); j++) begin
          group_expected[ate_base[p]+j].push_back(word[j*8+:8]);
          group_word_id[ate_base[p]+j].push_back(ate_word_next);
        end
        ate_words[ate_word_next] = '{
            slice: p,
            run: ate_run_serial[p],
            base: ate_base[p],
            count_log2: ate_count_log2[p],
            beats_left: 1 << ate_count_log2[p],
            left_cycle: 0
        };
        ate_word_next++;
        ate_out_credit[p]--;
        ate_words_out[p]++;
        if (ate_paced[p]) ate_quota[p]--;
        up[p].ate_out = '{valid: 1'b1, data: word};
      end

      // Status carries a cycle stamp so every delivery can be compared
      up[p].status.ate_active = ate_active[p];
      up[p].status.ate_group_base = GROUP_IDX_W'(ate_base[p]);
      up[p].status.ate_group_count_log2 = 2'(ate_count_log2[p]);
      up[p].status.busy = ate_busy[p];
      up[p].status.done.fail_bitmap = MAX_INTERVALS'(cycle + p);
    end
    slice_reach_up <= up;
    begin
      blh_slice_status_t [P-1:0] status;
      for (int p = 0; p < P; p++) status[p] = up[p].status;
      status_history.push_back(status);
    end
  endtask

  // The tester offers input beats and takes output beats per group
  task automatic step_tester();
    for (int g = 0; g < G; g++) begin
      bit ready;
      // Keep an offered beat until it transfers
      if (!in_offer_valid[g] || in_offer_taken[g]) begin
        in_offer_valid[g] = ate_in_on && !group_silent[g] && chance(ate_valid_rate);
        in_offer_data[g]  = 8'($urandom);
        if (group_counted[g] && in_offer_valid[g]) begin
          in_offer_data[g] = {group_tag[g], 6'(group_seq[g])};
          group_seq[g]++;
        end
      end
      in_offer_taken[g] = in_offer_valid[g] && ate_in_ready[g];
      if (in_offer_taken[g]) group_sent[g].push_back(in_offer_data[g]);
      ate_in_valid[g] <= in_offer_valid[g];
      ate_in_data[g]  <= in_offer_data[g];

      ready = chance(ate_ready_rate);
      ate_out_ready[g] <= ready;
      if (ate_out_valid[g] && ready) begin
        group_beats_out[g]++;
        if (group_expected[g].size() == 0) begin
          error($sformatf("group %0d: output beat not sent", g));
        end else begin
          if (ate_out_data[g] != group_expected[g].pop_front())
            error($sformatf("group %0d: output beat wrong", g));
          ate_beat_left(group_word_id[g].pop_front());
        end
      end
    end
    ate_words_prune();
  endtask

  // Count a beat out of its word, and the word out once every group has sent it
  function automatic void ate_beat_left(input int id);
    ate_words[id].beats_left--;
    if (ate_words[id].beats_left == 0) begin
      ate_words[id].left_cycle = cycle;
      ate_left_cycles[ate_words[id].slice].push_back(cycle);
    end
  endfunction

  // Forget words that left more than one crossing ago
  function automatic void ate_words_prune();
    int gone[$];
    foreach (ate_words[id]) begin
      if (ate_words[id].beats_left == 0 && cycle >= ate_words[id].left_cycle + int'(ONE_WAY))
        gone.push_back(id);
    end
    foreach (gone[k]) ate_words.delete(gone[k]);
  endfunction

  // Output words of an earlier run still queued that must leave before this
  // run takes input. Another partition's run holds it when the groups
  // overlap, and the slice's own earlier run when it used other groups.
  function automatic int ate_words_holding(input int p, input bit recent);
    int count;
    count = 0;
    foreach (ate_words[id]) begin
      ate_word_t word;
      bit holds;
      word = ate_words[id];
      if (word.slice != p) begin
        holds = word.base < ate_base[p] + (1 << ate_count_log2[p]) &&
            ate_base[p] < word.base + (1 << word.count_log2);
      end else begin
        holds = word.run != ate_run_serial[p] &&
            (word.base != ate_base[p] || word.count_log2 != ate_count_log2[p]);
      end
      if (holds && (word.beats_left != 0 || (recent && cycle < word.left_cycle + int'(ONE_WAY))))
        count++;
    end
    return count;
  endfunction

  // An input word reaches a running slice only one crossing after the last
  // word that holds its run has left
  function automatic void ate_input_hold_check(input int p);
    int holding;
    holding = ate_words_holding(p, 1'b1);
    if (holding != 0)
      error($sformatf(
            "slice %0d: input word forwarded while %0d output words of an earlier run held it",
            p,
            holding
            ));
  endfunction

  task automatic step(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic reset_all();
    // Freeze every guard before the reset reaches the stages
    freeze_force = 1'b1;
    step(FABRIC_STAGES + 1);
    rst_n = 1'b0;
    sched_fabric_ctrl = '0;
    diag_fabric_rerun_grant = '0;
    access_fabric_snap_word = '0;
    access_fabric_glb_cfg = '0;
    access_fabric_ate_owner = '0;
    access_fabric_table_credit = 1'b0;
    access_fabric_table_rsp = '0;
    diag_fabric_record_credit = 1'b0;
    ate_in_valid = '0;
    ate_in_data = '0;
    ate_out_ready = '0;
    slice_reach_up = '0;
    record_credit = '1;
    prefetch_waiting = '0;
    ate_active = '0;
    ate_busy = '0;
    ate_first_seen = '0;
    ate_paced = '0;
    ate_words.delete();
    ate_word_next = 0;
    for (int p = 0; p < P; p++) begin
      ate_first_in_cycle[p] = -1;
      ate_run_serial[p] = 0;
      ate_quota[p] = 0;
      ate_left_cycles[p].delete();
      record_seq[p] = 0;
      record_expected[p].delete();
      records_sent[p] = 0;
      records_taken[p] = 0;
      prefetch_delay[p] = 0;
      prefetch_grants[p] = 0;
      ate_base[p] = 0;
      ate_count_log2[p] = 0;
      ate_buffered[p] = 0;
      ate_out_credit[p] = ATE_FIFO_DEPTH;
      ate_words_in[p] = 0;
      ate_words_out[p] = 0;
      ate_idle_cycles[p] = 0;
      ate_discarded[p] = 0;
    end
    in_offer_valid = '0;
    in_offer_taken = '0;
    group_counted  = '0;
    group_silent   = '0;
    for (int g = 0; g < G; g++) begin
      group_tag[g] = '0;
      group_seq[g] = 0;
      group_sent[g].delete();
      group_expected[g].delete();
      group_word_id[g].delete();
      group_beats_out[g] = 0;
    end
    table_pending.delete();
    table_due.delete();
    table_queue.delete();
    log_fill = 0;
    ctrl_history.delete();
    snap_history.delete();
    status_history.delete();
    step(1);
    por_n = 1'b1;
    step(2);
    if (ate_in_ready != '0) error("ATE input ready during reset");
    rst_n = 1'b1;
    for (int p = 0; p < P; p++) begin
      if (!fabric_central_status[p].guarded || !fabric_central_status[p].recovering) begin
        error($sformatf("slice %0d: status shows the slice free right after reset", p));
      end
    end
    step(2);
    freeze_force = 1'b0;
  endtask

  // Records from every slice under random Diag backpressure
  task automatic test_records();
    int sent;
    $display("--- records, prefetches and controls with random backpressure");
    reset_all();
    record_on = 1;
    prefetch_on = 1;
    ctrl_on = 1;
    prefetch_delay_max = 20;
    for (int phase = 0; phase < 8; phase++) begin
      diag_ready_rate = (phase % 4) * 30 + 5;
      table_ready_rate = 100 - (phase % 3) * 40;
      record_rate = 10 + (phase % 2) * 80;
      step(600);
    end
    record_on = 0;
    prefetch_on = 0;
    ctrl_on = 0;
    diag_ready_rate = 60;
    table_ready_rate = 100;
    step(400);
    sent = 0;
    for (int p = 0; p < P; p++) begin
      sent += records_sent[p];
      if (records_taken[p] != records_sent[p] || record_expected[p].size() != 0)
        error($sformatf(
              "slice %0d: %0d records sent, %0d reached Diag", p, records_sent[p], records_taken[p]
              ));
      if (!record_credit[p]) error($sformatf("slice %0d: record credit not returned", p));
      if (prefetch_waiting[p]) error($sformatf("slice %0d: prefetch never answered", p));
    end
    $display("  %0d records from %0d slices, %0d errors so far", sent, P, errors);
  endtask

  // Every slice keeps a prefetch waiting, so grants must rotate
  task automatic test_prefetch_fairness();
    int lowest;
    int highest;
    $display("--- prefetch arbitration fairness");
    reset_all();
    prefetch_on = 1;
    prefetch_delay_max = 0;
    table_ready_rate = 100;
    step(3000);
    prefetch_on = 0;
    step(100);
    lowest  = prefetch_grants[0];
    highest = prefetch_grants[0];
    for (int p = 1; p < P; p++) begin
      if (prefetch_grants[p] < lowest) lowest = prefetch_grants[p];
      if (prefetch_grants[p] > highest) highest = prefetch_grants[p];
    end
    $display("  grants per slice between %0d and %0d", lowest, highest);
    if (highest - lowest > 1) error("prefetch grants are not shared evenly");
    if (lowest == 0) error("a slice got no prefetch grant");
  endtask

  // ATE words for one layout of owned groups
  task automatic test_ate(input int count_log2);
    int width;
    int owners;
    int words_in;
    int words_out;
    width  = 1 << count_log2;
    owners = G / width;
    $display("--- ATE routing, %0d group(s) per owner", width);
    reset_all();
    // Give each group set to a different slice, spread across the range
    for (int owner = 0; owner < owners; owner++) begin
      int p;
      p = (owner * 5 + 3) % P;
      ate_base[p] = owner * width;
      ate_count_log2[p] = count_log2;
      ate_active[p] = 1'b1;
      ate_busy[p] = 1'b1;
      for (int j = 0; j < width; j++) begin
        access_fabric_ate_owner[owner*width+j] = '{enable: 1'b1, partition: PART_W'(p)};
      end
    end
    ate_in_on  = 1;
    ate_out_on = 1;
    for (int phase = 0; phase < 6; phase++) begin
      ate_valid_rate  = 20 + 30 * (phase % 3);
      ate_ready_rate  = 90 - 30 * (phase % 3);
      slice_take_rate = 30 + 30 * (phase % 2);
      slice_send_rate = 80 - 40 * (phase % 2);
      step(700);
    end
    ate_in_on = 0;
    ate_out_on = 0;
    ate_ready_rate = 100;
    slice_take_rate = 100;
    step(200);
    words_in  = 0;
    words_out = 0;
    for (int p = 0; p < P; p++) begin
      words_in += ate_words_in[p];
      words_out += ate_words_out[p];
      if (ate_active[p] && ate_out_credit[p] != int'(ATE_FIFO_DEPTH))
        error($sformatf("slice %0d: output credits not all returned", p));
    end
    for (int g = 0; g < G; g++) begin
      if (group_expected[g].size() != 0) error($sformatf("group %0d: output beats lost", g));
      if (group_sent[g].size() > int'(ATE_FIFO_DEPTH))
        error($sformatf("group %0d: more beats left over than the FIFO holds", g));
    end
    if (words_in == 0 || words_out == 0) error("no ATE traffic");
    $display("  %0d words in, %0d words out, %0d errors so far", words_in, words_out, errors);
    ate_active = '0;
    ate_busy   = '0;
  endtask

  // Start an ATE run on one slice whose groups carry tagged beats
  task automatic ate_run_begin(input int p, input logic [1:0] tag, input int lead_cycles);
    for (int j = 0; j < (1 << ate_count_log2[p]); j++) begin
      group_counted[ate_base[p]+j] = 1'b1;
      group_silent[ate_base[p]+j] = 1'b0;
      group_tag[ate_base[p]+j] = tag;
      group_seq[ate_base[p]+j] = 0;
    end
    ate_in_on   = 1;
    ate_busy[p] = 1'b1;
    ate_run_serial[p]++;
    step(lead_cycles);
    ate_first_seen[p] = 1'b0;
    ate_first_in_cycle[p] = -1;
    ate_active[p] = 1'b1;
  endtask

  // Withdraw the tester's untaken offers on a slice's groups
  task automatic ate_silence(input int p);
    for (int j = 0; j < (1 << ate_count_log2[p]); j++) begin
      int group;
      group = ate_base[p] + j;
      group_counted[group] = 1'b0;
      group_silent[group] = 1'b1;
      if (!in_offer_taken[group]) in_offer_valid[group] = 1'b0;
    end
  endtask

  // Stop the run's shifts, then end its exit some cycles later. The tester
  // stops at once or keeps sending the old stream until the run is done.
  task automatic ate_run_end(input int p, input int exit_cycles, input bit offer_during_exit,
                             output int stale);
    ate_active[p] = 1'b0;
    if (!offer_during_exit) ate_silence(p);
    step(exit_cycles);
    ate_silence(p);
    ate_busy[p] = 1'b0;
    step(30);

    // Beats the tester sent and no slice took must be gone from the fabric
    stale = 0;
    for (int j = 0; j < (1 << ate_count_log2[p]); j++) begin
      int group;
      group = ate_base[p] + j;
      stale += group_sent[group].size();
      group_sent[group].delete();
    end
    if (ate_buffered[p] != 0) error($sformatf("slice %0d: words still buffered after its run", p));
  endtask

  // Check that the run's first word carries the first beat of its own stream
  task automatic ate_first_word_check(input int p, input logic [1:0] tag);
    if (!ate_first_seen[p]) begin
      error($sformatf("slice %0d: run with tag %0d took no word", p, tag));
      return;
    end
    for (int j = 0; j < (1 << ate_count_log2[p]); j++) begin
      if (ate_first_word[p][j*8+:8] != {tag, 6'd0})
        error($sformatf(
              "slice %0d: first word lane %0d is %02h, its own first beat is %02h",
              p,
              j,
              ate_first_word[p][j*8+:8],
              {
                tag, 6'd0
              }
              ));
    end
  endtask

  // Runs ended by an abort or by completion while beats are queued, each
  // followed by a run on the same groups, beside a neighbor run that goes on
  task automatic test_ate_abort();
    int victim;
    int neighbor;
    int stale;
    int stale_total;
    $display("--- ATE runs ending with beats queued, then a new run on the same groups");
    reset_all();
    victim = 1;
    neighbor = 2;
    ate_base[victim] = (G > 1) ? G / 2 : 0;
    ate_count_log2[victim] = (G > 1) ? 1 : 0;
    for (int j = 0; j < (1 << ate_count_log2[victim]); j++) begin
      access_fabric_ate_owner[ate_base[victim]+j] = '{enable: 1'b1, partition: PART_W'(victim)};
    end
    if (G > 1) begin
      ate_base[neighbor] = 0;
      ate_count_log2[neighbor] = 0;
      access_fabric_ate_owner[0] = '{enable: 1'b1, partition: PART_W'(neighbor)};
      ate_active[neighbor] = 1'b1;
    end
    ate_out_on = 1;
    ate_ready_rate = 70;
    stale_total = 0;

    for (int round = 0; round < 8; round++) begin
      logic [1:0] tag;
      bit offer_during_exit;
      string exit_note;
      tag = 2'(round);
      offer_during_exit = (round % 4 >= 2);
      // Stall the slice in even rounds so both buffers fill, stream in odd ones
      slice_take_rate = (round % 2 == 0) ? 0 : 60;
      ate_valid_rate = (round % 2 == 0) ? 100 : 60;
      ate_run_begin(victim, tag, 10 + 7 * round);
      step(40 + 13 * round);
      ate_first_word_check(victim, tag);
      ate_run_end(victim, 5 + 9 * round, offer_during_exit, stale);
      exit_note = offer_during_exit ? ", input offered during the exit" : "";
      stale_total += stale;
      if (round % 2 == 0 && stale == 0)
        error($sformatf("round %0d: no beats were queued when the run ended", round));
      $display("  round %0d: %0d beats dropped by the fabric, %0d words dropped by the slice%s",
               round, stale, ate_discarded[victim], exit_note);
      ate_discarded[victim] = 0;
    end

    // Last run on the groups, tagged unlike round 7, after which everything drains
    ate_run_begin(victim, 2'd0, 5);
    step(200);
    ate_first_word_check(victim, 2'd0);
    ate_in_on = 0;
    ate_out_on = 0;
    ate_ready_rate = 100;
    slice_take_rate = 100;
    step(200);
    for (int g = 0; g < G; g++) begin
      if (group_expected[g].size() != 0) error($sformatf("group %0d: output beats lost", g));
    end
    if (G > 1 && ate_words_in[neighbor] == 0) error("neighbor run took no words");
    $display("  %0d stale beats dropped over 8 runs, neighbor took %0d words, %0d errors so far",
             stale_total, ate_words_in[neighbor], errors);
    ate_active = '0;
    ate_busy   = '0;
  endtask

  // Run one slice's ATE stream, then wait until every output word it sent
  // has left on its own groups and every output credit is back
  task automatic ate_owned_run(input int p, input int base, input int count_log2,
                               input logic [1:0] tag, input int cycles);
    int beats_before [G];
    int words_before;
    int words;
    int stale;
    int waited;
    bit pending;

    // Start the run on its groups
    ate_base[p] = base;
    ate_count_log2[p] = count_log2;
    words_before = ate_words_out[p];
    for (int g = 0; g < G; g++) beats_before[g] = group_beats_out[g];
    ate_run_begin(p, tag, 8);
    step(cycles);
    ate_first_word_check(p, tag);
    ate_run_end(p, 20, 1'b0, stale);

    // Wait for the output words to leave at the tester's own rate
    waited = 0;
    do begin
      pending = ate_out_credit[p] != int'(ATE_FIFO_DEPTH);
      for (int g = 0; g < G; g++) pending |= group_expected[g].size() != 0;
      if (pending) step(1);
      waited++;
    end while (pending && waited < DRAIN_LIMIT);

    // Compare every group's beats with the words the slice sent
    words = ate_words_out[p] - words_before;
    if (words == 0) error($sformatf("slice %0d: run sent no output word", p));
    if (ate_out_credit[p] != int'(ATE_FIFO_DEPTH))
      error($sformatf(
            "slice %0d: %0d of %0d output credits back after the run",
            p,
            ate_out_credit[p],
            ATE_FIFO_DEPTH
            ));
    for (int g = 0; g < G; g++) begin
      int beats;
      int owned;
      beats = group_beats_out[g] - beats_before[g];
      owned = (g >= base && g < base + (1 << count_log2)) ? words : 0;
      if (group_expected[g].size() != 0)
        error($sformatf("group %0d: %0d output beats never left", g, group_expected[g].size()));
      if (beats != owned)
        error($sformatf(
              "group %0d: %0d beats left during slice %0d's run, %0d expected", g, beats, p, owned
              ));
    end
    $display("  slice %0d on groups %0d to %0d: %0d words out, %0d input beats dropped at the end",
             p, base, base + (1 << count_log2) - 1, words, stale);
  endtask

  // Groups move between owners while an idle owner's status still shows its
  // last group range. Slice 3 runs on four groups and keeps base 0, count 4.
  // Group 0 then moves to slice 5, which runs on it alone, and groups 2 and 3
  // move to slice 7, whose tester takes output beats rarely.
  task automatic test_ate_owner_moves();
    $display("--- ATE groups moved from an idle owner that keeps its group range");
    reset_all();
    group_silent = '1;
    ate_out_on = 1;
    ate_valid_rate = 100;
    ate_ready_rate = 100;
    slice_take_rate = 100;
    slice_send_rate = 100;
    for (int g = 0; g < 4; g++)
      access_fabric_ate_owner[g] = '{enable: 1'b1, partition: PART_W'(3)};
    ate_owned_run(3, 0, 2, 2'd1, 120);

    access_fabric_ate_owner[0] = '{enable: 1'b1, partition: PART_W'(5)};
    step(4);
    ate_owned_run(5, 0, 0, 2'd2, 150);

    access_fabric_ate_owner[2] = '{enable: 1'b1, partition: PART_W'(7)};
    access_fabric_ate_owner[3] = '{enable: 1'b1, partition: PART_W'(7)};
    step(4);
    ate_ready_rate = 5;
    ate_owned_run(7, 2, 1, 2'd3, 2000);

    ate_in_on = 0;
    ate_out_on = 0;
    ate_ready_rate = 100;
    $display("  %0d errors so far", errors);
  endtask

  // Start a paced run that shifts a given number of words on its groups
  task automatic ate_paced_begin(input int p, input int base, input int count_log2,
                                 input logic [1:0] tag, input int words);
    ate_base[p] = base;
    ate_count_log2[p] = count_log2;
    ate_paced[p] = 1'b1;
    ate_quota[p] = words;
    ate_run_begin(p, tag, 8);
  endtask

  // Let a paced run shift until its quota is spent, the tester holding
  // every output beat, and check that the words wait at the groups
  task automatic ate_fill_queue(input int p, input int words);
    int waited;
    waited = 0;
    while (ate_quota[p] != 0 && waited < DRAIN_LIMIT) begin
      step(1);
      waited++;
    end
    step(2 * FABRIC_ROUND_TRIP);
    if (ate_quota[p] != 0)
      error($sformatf("slice %0d: shifted %0d of %0d words", p, words - ate_quota[p], words));
    if (ate_out_credit[p] != int'(ATE_FIFO_DEPTH) - words)
      error($sformatf(
            "slice %0d: %0d output credits held with %0d words queued, %0d expected",
            p,
            ate_out_credit[p],
            words,
            int'(ATE_FIFO_DEPTH) - words
            ));
    for (int j = 0; j < (1 << ate_count_log2[p]); j++) begin
      int group;
      group = ate_base[p] + j;
      if (group_expected[group].size() != words)
        error(
            $sformatf(
            "group %0d: %0d beats queued, %0d expected", group, group_expected[group].size(), words
            ));
      if (!ate_out_valid[group]) error($sformatf("group %0d: queued words not offered", group));
    end
  endtask

  // Start a paced run on group 0 with the tester holding every output beat,
  // fill the output queue with the given count of words and abort the run
  task automatic ate_abort_with_queue(input int p, input int queued);
    int stale;
    reset_all();
    group_silent = '1;
    ate_out_on = 1;
    ate_valid_rate = 100;
    ate_ready_rate = 0;
    slice_take_rate = 100;
    access_fabric_ate_owner[0] = '{enable: 1'b1, partition: PART_W'(p)};
    ate_paced_begin(p, 0, 0, 2'd1, queued);
    ate_fill_queue(p, queued);
    ate_run_end(p, 10, 1'b0, stale);
  endtask

  // Wait until a paced run has shifted its quota, every output word has left
  // and both slices have every credit back. Note when the earlier words
  // that hold the run are all gone.
  task automatic ate_paced_finish(input int p, input int other, output int held_until);
    int waited;
    bit pending;
    held_until = -1;
    waited = 0;
    do begin
      if (held_until < 0 && ate_words_holding(p, 1'b0) == 0) held_until = cycle;
      pending = ate_quota[p] != 0 || ate_out_credit[p] != int'(ATE_FIFO_DEPTH) ||
          ate_out_credit[other] != int'(ATE_FIFO_DEPTH);
      for (int g = 0; g < G; g++) pending |= group_expected[g].size() != 0;
      if (pending) step(1);
      waited++;
    end while (pending && waited < ATE_RUN_LIMIT);
    if (ate_quota[p] != 0)
      error($sformatf(
            "slice %0d: run stalled with %0d words left to shift after %0d cycles",
            p,
            ate_quota[p],
            waited
            ));
    for (int g = 0; g < G; g++) begin
      if (group_expected[g].size() != 0)
        error($sformatf("group %0d: %0d output beats never left", g, group_expected[g].size()));
    end
    for (int k = 0; k < 2; k++) begin
      int slice;
      slice = (k == 0) ? p : other;
      if (ate_out_credit[slice] != int'(ATE_FIFO_DEPTH))
        error($sformatf(
              "slice %0d: %0d of %0d output credits back, words sent minus credits returned %0d",
              slice,
              ate_out_credit[slice],
              ATE_FIFO_DEPTH,
              int'(ATE_FIFO_DEPTH) - ate_out_credit[slice]
              ));
    end
  endtask

  // Check that a held run took its first input word soon after the words
  // holding it had gone
  task automatic ate_release_check(input int p, input int held_until, input int start_cycle);
    int from;
    from = (held_until > start_cycle) ? held_until : start_cycle;
    if (ate_first_in_cycle[p] < 0) begin
      error($sformatf("slice %0d: run took no input word", p));
    end else if (ate_first_in_cycle[p] > from + int'(ATE_START_LIMIT)) begin
      error($sformatf(
            "slice %0d: first input word %0d cycles after the run was free to take it, limit %0d",
            p,
            ate_first_in_cycle[p] - from,
            ATE_START_LIMIT
            ));
    end
  endtask

  // A group moves to another partition while an aborted run's output words
  // are queued on it. The new owner runs either after they have left or at
  // once, with the tester taking beats slowly.
  task automatic test_ate_queued_move(input int queued, input bit drain_first);
    int old_owner;
    int new_owner;
    int stale;
    int held_until;
    int start_cycle;
    int beats_before;
    int words_before;
    int new_words;
    string order;
    old_owner = 3;
    new_owner = 2;
    order = drain_first ? "drained before the next run" : "next run started at once";
    $display("--- ATE group 0 moved with %0d output words of an aborted run queued, %s", queued,
             order);

    // Fill the queue while the tester holds the output beats, and abort
    ate_abort_with_queue(old_owner, queued);
    beats_before = group_beats_out[0];
    ate_first_word_check(old_owner, 2'd1);

    // Check the queue and move the group
    if (group_expected[0].size() != queued)
      error(
          $sformatf(
          "group 0: %0d of %0d words still queued after the abort", group_expected[0].size(), queued
          ));
    access_fabric_ate_owner[0] = '{enable: 1'b1, partition: PART_W'(new_owner)};
    step(4);
    $display("  slice %0d aborted with %0d words queued, group 0 now owned by slice %0d",
             old_owner, group_expected[0].size(), new_owner);

    // Let the old words leave first, if asked
    if (drain_first) begin
      int waited;
      ate_ready_rate = 50;
      waited = 0;
      while ((group_expected[0].size() != 0 ||
              ate_out_credit[old_owner] != int'(ATE_FIFO_DEPTH)) && waited < DRAIN_LIMIT) begin
        step(1);
        waited++;
      end
      step(2 * FABRIC_ROUND_TRIP);
      if (group_expected[0].size() != 0)
        error($sformatf("group 0: %0d old words never left", group_expected[0].size()));
      if (ate_out_credit[old_owner] != int'(ATE_FIFO_DEPTH))
        error($sformatf(
              "slice %0d: %0d of %0d credits back for its old words",
              old_owner,
              ate_out_credit[old_owner],
              ATE_FIFO_DEPTH
              ));
      if (ate_out_credit[new_owner] != int'(ATE_FIFO_DEPTH))
        error($sformatf(
              "slice %0d: %0d credits after the old words left, %0d expected",
              new_owner,
              ate_out_credit[new_owner],
              ATE_FIFO_DEPTH
              ));
      $display("  %0d cycles of draining, %0d old words queued, credits %0d and %0d", waited,
               group_expected[0].size(), ate_out_credit[old_owner], ate_out_credit[new_owner]);
    end

    // Run the new owner with the tester taking beats slowly
    ate_ready_rate = 5;
    new_words = 3 * ATE_FIFO_DEPTH + 4;
    words_before = ate_words_out[new_owner];
    ate_paced_begin(new_owner, 0, 0, 2'd2, new_words);
    start_cycle = cycle;
    ate_paced_finish(new_owner, old_owner, held_until);
    ate_first_word_check(new_owner, 2'd2);
    ate_release_check(new_owner, held_until, start_cycle);
    if (ate_words_out[new_owner] - words_before != new_words)
      error($sformatf(
            "slice %0d: sent %0d of %0d words",
            new_owner,
            ate_words_out[new_owner] - words_before,
            new_words
            ));
    if (group_beats_out[0] - beats_before != queued + new_words)
      error($sformatf(
            "group 0: %0d beats left, %0d expected",
            group_beats_out[0] - beats_before,
            queued + new_words
            ));
    $display("  slice %0d: old words gone after %0d cycles, first input after %0d, %0d words out",
             new_owner, (held_until > start_cycle) ? held_until - start_cycle : 0,
             ate_first_in_cycle[new_owner] - start_cycle, ate_words_out[new_owner] - words_before);
    ate_run_end(new_owner, 10, 1'b0, stale);
    ate_in_on = 0;
    ate_out_on = 0;
    ate_ready_rate = 100;
    ate_paced = '0;
    $display("  %0d errors so far", errors);
  endtask

  // A slice aborted with a full output queue runs again on the same groups.
  // Its own old words must not hold its input.
  task automatic test_ate_rerun_same_groups();
    int slice;
    int stale;
    int held_until;
    int start_cycle;
    int words;
    slice = 1;
    $display("--- ATE run aborted with a full output queue, next run on the same group");

    // Fill the queue and abort
    ate_abort_with_queue(slice, ATE_FIFO_DEPTH);

    // Rerun while the tester still holds the old words
    words = 2 * ATE_FIFO_DEPTH + 4;
    ate_paced_begin(slice, 0, 0, 2'd2, words);
    start_cycle = cycle;
    step(ATE_START_LIMIT + 20);
    ate_release_check(slice, -1, start_cycle);
    if (ate_out_credit[slice] != 0)
      error($sformatf(
            "slice %0d: %0d output credits back with no word gone", slice, ate_out_credit[slice]));
    $display("  first input word %0d cycles after the start, with %0d old words queued",
             ate_first_in_cycle[slice] - start_cycle, group_expected[0].size());

    // Take the beats and let the run finish
    ate_ready_rate = 30;
    ate_paced_finish(slice, slice, held_until);
    ate_first_word_check(slice, 2'd2);
    if (group_beats_out[0] != int'(ATE_FIFO_DEPTH) + words)
      error(
          $sformatf(
          "group 0: %0d beats left, %0d expected", group_beats_out[0], int'(ATE_FIFO_DEPTH) + words
          ));
    $display("  %0d words of both runs out, credits %0d of %0d", ate_words_out[slice],
             ate_out_credit[slice], ATE_FIFO_DEPTH);
    ate_run_end(slice, 10, 1'b0, stale);
    ate_in_on = 0;
    ate_out_on = 0;
    ate_ready_rate = 100;
    ate_paced = '0;
    $display("  %0d errors so far", errors);
  endtask

  // A slice aborted with a full output queue on group 0 runs next on group 1.
  // Its old words hold the new run until they leave, and group 0 then serves
  // another slice.
  task automatic test_ate_rerun_other_group();
    int slice;
    int stale;
    int held_until;
    int start_cycle;
    int words;
    int words_before;
    slice = 3;
    $display("--- ATE run aborted with a full output queue on group 0, next run on group 1");

    // Fill the queue and abort
    ate_abort_with_queue(slice, ATE_FIFO_DEPTH);

    // Run on group 1 while the tester holds every output beat
    access_fabric_ate_owner[1] = '{enable: 1'b1, partition: PART_W'(slice)};
    step(4);
    words = 2 * ATE_FIFO_DEPTH + 4;
    words_before = ate_words_out[slice];
    ate_paced_begin(slice, 1, 0, 2'd2, words);
    start_cycle = cycle;
    step(200);
    if (ate_first_in_cycle[slice] >= 0)
      error($sformatf(
            "slice %0d: input word %0d cycles after the start, with %0d old words queued",
            slice,
            ate_first_in_cycle[slice] - start_cycle,
            group_expected[0].size()
            ));

    // Take beats on every group
    ate_ready_rate = 30;
    ate_paced_finish(slice, slice, held_until);
    ate_first_word_check(slice, 2'd2);
    ate_release_check(slice, held_until, start_cycle);
    if (ate_words_out[slice] - words_before != words)
      error($sformatf(
            "slice %0d: sent %0d of %0d words on group 1",
            slice,
            ate_words_out[slice] - words_before,
            words
            ));
    if (group_beats_out[0] != int'(ATE_FIFO_DEPTH) || group_beats_out[1] != words)
      error($sformatf(
            "groups 0 and 1: %0d and %0d beats left, %0d and %0d expected",
            group_beats_out[0],
            group_beats_out[1],
            ATE_FIFO_DEPTH,
            words
            ));
    $display("  old words gone %0d cycles after the start, first input word after %0d",
             held_until - start_cycle, ate_first_in_cycle[slice] - start_cycle);
    ate_run_end(slice, 10, 1'b0, stale);
    ate_paced = '0;

    // Serve another slice on group 0
    access_fabric_ate_owner[0] = '{enable: 1'b1, partition: PART_W'(5)};
    step(4);
    ate_ready_rate  = 70;
    slice_send_rate = 70;
    ate_owned_run(5, 0, 0, 2'd3, 300);
    ate_in_on = 0;
    ate_out_on = 0;
    ate_ready_rate = 100;
    $display("  %0d errors so far", errors);
  endtask

  initial begin
    por_n = 1'b0;
    rst_n = 1'b0;
    phase_ref = 1'b0;
    reset_reach_guard_freeze = '1;
    $display("fabric port stages %0d, reach stages %0d, ATE credits %0d", FABRIC_PORT_STAGES,
             FABRIC_STAGES, ATE_FIFO_DEPTH);
    test_records();
    test_prefetch_fairness();
    for (int count_log2 = 0; (1 << count_log2) <= G; count_log2++) begin
      test_ate(count_log2);
    end
    test_ate_abort();
    if (G >= 4) test_ate_owner_moves();
    else $display("--- ATE owner moves need four groups, the build has %0d", G);
    test_ate_queued_move(ATE_FIFO_DEPTH, 1'b1);
    test_ate_queued_move(ATE_FIFO_DEPTH, 1'b0);
    test_ate_queued_move(ATE_FIFO_DEPTH - 2, 1'b1);
    test_ate_queued_move(ATE_FIFO_DEPTH / 2, 1'b0);
    test_ate_rerun_same_groups();
    if (G >= 2) test_ate_rerun_other_group();
    else $display("--- ATE run moved to another group needs two groups, the build has %0d", G);
    $display("--- reach stages: %0d slice cycles compared, %0d freeze changes", reach_checks,
             freeze_changes);
    if (reach_checks == 0 || freeze_changes == 0) error("reach stages never compared");
    if (errors == 0) begin
      $display("PASS blh_fabric_tb");
      $finish;
    end else begin
      $display("FAIL blh_fabric_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
