// Fabric-side driver

// Drives everything the fabric sends a slice and answers its requests:
// snapshot words, controls, prefetch replies, record credits, rerun grants
// and ATE words and credits. Checks the slice's side of each protocol.
class blh_slice_fabric;
  // Cycles from the reset controller's freeze flop to the slice's guard: the
  // reach stages and the slice's boundary flop
  localparam int unsigned FREEZE_TRANSIT = FABRIC_STAGES + 1;

  virtual blh_slice_if vif;
  int unsigned partition;

  // Answer timing
  int unsigned table_latency_min = 1;
  int unsigned table_latency_max = 4;
  bit table_hold;
  int unsigned credit_delay_min = 1;
  int unsigned credit_delay_max = 6;
  int unsigned grant_delay_min = 2;
  int unsigned grant_delay_max = 10;
  bit grant_hold;
  int unsigned ate_in_percent = 80;
  int unsigned ate_out_delay_min = 1;
  int unsigned ate_out_delay_max = 6;
  int unsigned snap_gap_percent = 30;
  // Hold every record as a full fail log does, until the slice removes it
  bit log_full;

  // Table that the prefetch replies read
  blh_table_entry_t table_entries[MAX_INTERVALS];

  // Requests from the test, applied at the next tick
  bit start_request;
  bit abort_request;
  bit abort_budget_request;
  bit recover_request;
  bit hold;
  bit [31:0] snap_queue[$];
  int unsigned snap_partition_queue[$];
  int unsigned snap_index_queue[$];
  int unsigned warm_reset_low_cycles;
  bit warm_reset_request;
  bit por_request;

  // Cycles at which controls were driven
  longint start_cycle;
  longint abort_cycle;
  longint recover_cycle;

  // Observations
  blh_fail_record_t records[$];
  longint record_cycles[$];
  blh_ate_word_t ate_out_words[$];
  blh_slice_done_t dones[$];
  longint done_cycles[$];
  int unsigned prefetch_count;
  int unsigned record_dropped_cycles;
  int unsigned held_drops;
  int unsigned held_discards;
  longint held_drop_cycles[$];
  int unsigned recovering_cycles;
  int unsigned faulted_cycles;
  int unsigned ate_words_sent;
  bit ate_was_active;
  int unsigned ate_base_seen;
  int unsigned ate_count_seen;

  // Protocol state
  int unsigned record_credits;
  longint credit_due[$];
  bit record_held;
  blh_fail_record_t held_record;
  bit prefetch_outstanding;
  bit reply_pending;
  longint reply_due;
  int unsigned reply_entry;
  bit grant_pending;
  longint grant_due;
  int unsigned ate_in_credits;
  blh_ate_word_t ate_in_stream[$];
  int unsigned ate_out_credits;
  longint ate_out_credit_due[$];

  // Warm reset sequence state, and the cycles in which the last sequence
  // drove the freeze, asserted rst_n and released the freeze at the reset
  // controller
  int reset_phase;
  longint reset_next;
  longint freeze_cycle;
  longint reset_cycle;
  longint thaw_cycle;

  function new(virtual blh_slice_if vif, int unsigned partition);
    this.vif = vif;
    this.partition = partition;
    foreach (table_entries[k]) table_entries[k] = '0;
    reset_protocol();
    reset_phase = 0;
  endfunction

  // Return to the state the fabric has after its reset
  function void reset_protocol();
    record_credits = 1;
    credit_due.delete();
    record_held = 0;
    prefetch_outstanding = 0;
    reply_pending = 0;
    grant_pending = 0;
    ate_in_credits = ATE_FIFO_DEPTH;
    ate_out_credits = ATE_FIFO_DEPTH;
    ate_out_credit_due.delete();
    hold = 0;
    start_request = 0;
    abort_request = 0;
    abort_budget_request = 0;
    recover_request = 0;
  endfunction

  // Forget what earlier runs left behind
  function void clear_observations();
    records.delete();
    record_cycles.delete();
    ate_out_words.delete();
    dones.delete();
    done_cycles.delete();
    prefetch_count = 0;
    record_dropped_cycles = 0;
    held_drops = 0;
    held_discards = 0;
    held_drop_cycles.delete();
    recovering_cycles = 0;
    faulted_cycles = 0;
    ate_words_sent = 0;
    ate_was_active = 0;
  endfunction

  // Queue the snapshot words of a run, with words for other partitions mixed in
  function void queue_snapshot(bit [31:0] words[$], bit with_noise);
    foreach (words[i]) begin
      if (with_noise && ($urandom % 100) < 30) begin
        snap_queue.push_back($urandom);
        snap_partition_queue.push_back(other_partition());
        snap_index_queue.push_back($urandom % RUN_CFG_WORDS);
      end
      snap_queue.push_back(words[i]);
      snap_partition_queue.push_back(partition);
      snap_index_queue.push_back(i);
    end
  endfunction

  // Queue words for other partitions only
  function void queue_noise(int unsigned count);
    repeat (count) begin
      snap_queue.push_back($urandom);
      snap_partition_queue.push_back(other_partition());
      snap_index_queue.push_back($urandom % RUN_CFG_WORDS);
    end
  endfunction

  function int unsigned other_partition();
    int unsigned value;
    value = $urandom % NUM_PARTITIONS;
    if (value == partition) value = (partition + 1) % NUM_PARTITIONS;
    return value;
  endfunction

  function bit snapshot_sent();
    return snap_queue.size() == 0;
  endfunction

  static function longint draw(int unsigned low, int unsigned high);
    if (high <= low) return longint'(low);
    return longint'(low + ($urandom % (high - low + 1)));
  endfunction

  // Owned ATE width of the running configuration
  function int unsigned ate_width();
    return 8 << vif.up.status.ate_group_count_log2;
  endfunction

  // Sample the slice and drive the fabric side for this cycle
  function void tick(longint now);
    blh_slice_up_t   up;
    blh_slice_down_t down;
    blh_snap_word_t  snap;
    up   = vif.up;
    down = '0;
    snap = '0;

    // Step the warm reset sequence: freeze, reset, release, unfreeze
    step_reset(now);

    // Hold the fabric in reset with the slice
    if (!vif.rst_n || !vif.por_n) begin
      reset_protocol();
      vif.down = '0;
      vif.snap_word = '0;
      return;
    end

    // Note run ends
    if (up.status.done.valid) begin
      dones.push_back(up.status.done);
      done_cycles.push_back(now);
    end
    if (up.status.record_dropped) record_dropped_cycles++;
    if (up.status.recovering) recovering_cycles++;
    if (up.status.faulted) faulted_cycles++;
    if (up.status.ate_active) begin
      ate_was_active = 1;
      ate_base_seen  = up.status.ate_group_base;
      ate_count_seen = up.status.ate_group_count_log2;
    end

    // Take a prefetch request
    if (up.prefetch.valid) begin
      prefetch_count++;
      if (prefetch_outstanding) begin
        blh_slice_log::error(
            $sformatf(
            "prefetch of entry %0d while entry %0d is outstanding", up.prefetch.entry, reply_entry
            ));
      end
      prefetch_outstanding = 1;
      reply_pending = 1;
      reply_entry = up.prefetch.entry;
      reply_due = now + draw(table_latency_min, table_latency_max);
    end

    // Remove a held record on a drop or a discard, and count only a drop
    // that removed one
    if (record_held && (up.status.record_dropped || up.status.record_discard)) begin
      record_held = 0;
      if (up.status.record_dropped) begin
        held_drops++;
        held_drop_cycles.push_back(now);
      end else begin
        held_discards++;
      end
      credit_due.push_back(now);
    end

    // Take a fail record, which must come with a credit. A full log holds it.
    if (up.record.valid && log_full) begin
      if (record_credits == 0) blh_slice_log::error("fail record sent without a credit");
      else record_credits--;
      if (record_held) blh_slice_log::error("fail record sent while another is held");
      record_held = 1;
      held_record = up.record.record;
    end else if (up.record.valid) begin
      if (record_credits == 0) blh_slice_log::error("fail record sent without a credit");
      else record_credits--;
      records.push_back(up.record.record);
      if ($test$plusargs("SHIFT_DUMP")) begin
        $display("RECORD %0d %0d %0d %h %h", up.record.record.kind, up.record.record.interval,
                 up.record.record.pattern, up.record.record.expected, up.record.record.actual);
      end
      record_cycles.push_back(now);
      credit_due.push_back(now + draw(credit_delay_min, credit_delay_max));
    end

    // Take an ATE output word, which must come with a credit
    if (up.ate_out.valid) begin
      blh_ate_word_t word;
      if (ate_out_credits == 0) blh_slice_log::error("ATE output word sent without a credit");
      else ate_out_credits--;
      word = '0;
      for (int unsigned b = 0; b < ate_width(); b++) word[b] = up.ate_out.data[b];
      ate_out_words.push_back(word);
      ate_out_credit_due.push_back(now + draw(ate_out_delay_min, ate_out_delay_max));
    end

    // Take an ATE input credit back
    if (up.ate_in_credit) begin
      if ($test$plusargs("ATE_TRACE")) $display("[%0d] ATE in credit", now);
      ate_in_credits++;
      if (ate_in_credits > ATE_FIFO_DEPTH) begin
        blh_slice_log::error("ATE input credit returned beyond the FIFO depth");
      end
    end

    // Drive the controls the test asked for
    down.ctrl.hold = hold;
    if (start_request) begin
      down.ctrl.start = 1'b1;
      start_request = 0;
      start_cycle = now;
    end
    if (abort_request) begin
      down.ctrl.abort_run = 1'b1;
      down.ctrl.abort_budget = abort_budget_request;
      abort_request = 0;
      abort_budget_request = 0;
      abort_cycle = now;
    end
    if (recover_request) begin
      down.ctrl.recover = 1'b1;
      recover_request = 0;
      recover_cycle = now;
    end

    // Grant a rerun some cycles after it is asked for
    if (up.status.rerun_req && !grant_pending && !up.status.rerun_active && !grant_hold) begin
      grant_pending = 1;
      grant_due = now + draw(grant_delay_min, grant_delay_max);
    end
    if (grant_pending && now >= grant_due && !grant_hold) begin
      down.ctrl.rerun_grant = 1'b1;
      grant_pending = 0;
    end

    // Return a record credit when its record has been taken
    if (credit_due.size() > 0 && now >= credit_due[0]) begin
      void'(credit_due.pop_front());
      down.ctrl.record_credit = 1'b1;
      record_credits++;
    end

    // Answer the prefetch
    if (reply_pending && now >= reply_due && !table_hold) begin
      down.table_rsp.valid = 1'b1;
      down.table_rsp.partition = PART_W'(partition);
      down.table_rsp.entry = INTERVAL_W'(reply_entry);
      down.table_rsp.data = table_entries[reply_entry];
      reply_pending = 0;
      prefetch_outstanding = 0;
    end

    // Forward an ATE input word while the slice takes them
    if (up.status.ate_active && ate_in_credits > 0 && ate_in_stream.size() > 0 &&
        ($urandom % 100) < ate_in_percent) begin
      down.ate_in.valid = 1'b1;
      down.ate_in.data  = ate_in_stream.pop_front();
      ate_in_credits--;
      if ($test$plusargs("ATE_TRACE")) $display("[%0d] ATE in word %0d", now, ate_words_sent);
      ate_words_sent++;
    end

    // Return an ATE output credit once the word has left the groups
    if (ate_out_credit_due.size() > 0 && now >= ate_out_credit_due[0]) begin
      void'(ate_out_credit_due.pop_front());
      down.ate_out_credit = 1'b1;
      ate_out_credits++;
    end

    // Send the next snapshot word
    if (snap_queue.size() > 0 && ($urandom % 100) >= snap_gap_percent) begin
      snap.valid = 1'b1;
      snap.data = snap_queue.pop_front();
      snap.partition = PART_W'(snap_partition_queue.pop_front());
      snap.index = RUN_CFG_IDX_W'(snap_index_queue.pop_front());
    end

    vif.down = down;
    vif.snap_word = snap;
  endfunction

  // Let the log take records again, starting with a held one
  function void release_log(longint now);
    log_full = 0;
    if (record_held) begin
      record_held = 0;
      records.push_back(held_record);
      record_cycles.push_back(now);
      credit_due.push_back(now);
    end
  endfunction

  // Ask for a warm reset: freeze, rst_n low for some cycles, release, unfreeze
  function void warm_reset(int unsigned low_cycles);
    warm_reset_low_cycles = low_cycles;
    warm_reset_request = 1;
  endfunction

  // The sequence stays busy until the thaw is a cycle from the slice's guard
  function bit warm_reset_busy();
    return warm_reset_request || reset_phase != 0;
  endfunction

  // First cycle in which the slice's guard is no longer frozen after the
  // last sequence
  function longint guard_thaw_cycle();
    return thaw_cycle + longint'(FREEZE_TRANSIT);
  endfunction

  // Follow the reset controller's sequence. Its freeze flop rises a cycle
  // before the lead count starts, and falls the trail after rst_n rises.
  // Both edges then cross the reach stages to the slice.
  protected function void step_reset(longint now);
    if (warm_reset_request && reset_phase == 0) begin
      warm_reset_request = 0;
      vif.guard_freeze = 1'b1;
      freeze_cycle = now;
      reset_phase = 1;
      reset_next = now + longint'(RESET_FREEZE_LEAD + 1);
    end else if (reset_phase == 1 && now >= reset_next) begin
      vif.rst_n   = 1'b0;
      reset_cycle = now;
      reset_phase = 2;
      reset_next  = now + longint'(warm_reset_low_cycles);
    end else if (reset_phase == 2 && now >= reset_next) begin
      vif.rst_n   = 1'b1;
      reset_phase = 3;
      reset_next  = now + longint'(RESET_FREEZE_TRAIL);
    end else if (reset_phase == 3 && now >= reset_next) begin
      vif.guard_freeze = 1'b0;
      thaw_cycle = now;
      reset_phase = 4;
      reset_next = now + longint'(FREEZE_TRANSIT - 1);
    end else if (reset_phase == 4 && now >= reset_next) begin
      reset_phase = 0;
    end
  endfunction
endclass
