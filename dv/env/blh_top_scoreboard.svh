// Partition-port scoreboard

// Follows every partition's ports each cycle. Checks the scan_in stream of
// every expected run shift by shift, keeps the unloads for the signature
// dump, and checks the shift-activity budget.
class blh_top_scoreboard;
  localparam int unsigned PARTS = blh_build_pkg::NUM_PARTITIONS;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;

  virtual blh_part_if vif;

  // Expected runs
  blh_run_model expected[PARTS];
  bit checking[PARTS];
  int unsigned shift_index[PARTS];
  int unsigned shift_errors[PARTS];
  bit keep_unloads[PARTS];
  bit aborted[PARTS];
  // Set once the run has been told to end; scan_in is not compared after it
  bit ending[PARTS];
  longint unsigned aborted_at[PARTS];
  // Cycles after the abort input in which a shift pulse may still come: the
  // abort reaches the clock controller in cycle S + 4, and a 1:4 enable
  // window open then completes three cycles later
  int unsigned abort_latency = blh_pkg::FABRIC_STAGES + 4 + 3;
  blh_chain_bits_t unloads[PARTS][$];

  // Capture dump of partition 0
  bit keep_dumps;
  int unsigned dump_windows[$];
  blh_chain_bits_t dump_loaded[$][$];
  blh_chain_bits_t dump_captured[$][$];
  int unsigned dump_length;

  // Budget check
  bit budget_check;
  int unsigned cost[PARTS];
  int unsigned divider[PARTS];
  longint unsigned last_shift[PARTS];
  bit shifted[PARTS];
  longint unsigned budget_now = 'hFFFF;
  longint unsigned budget_grace = 'hFFFF;
  longint unsigned budget_written;
  // Cycles after a BUDGET write in which the old value is still allowed: the
  // write acts two cycles after it completes, its hold crosses a unit port and
  // one way to the slice, and the run stops within a capture window and a
  // shift period, which 90 cycles cover for every setting the tests draw
  int unsigned budget_settle = 2 + blh_pkg::UNIT_PORT_STAGES + blh_pkg::FABRIC_ONE_WAY + 90;
  int unsigned budget_errors;
  longint unsigned peak_activity;
  longint unsigned last_activity;
  longint unsigned last_allowed;
  longint unsigned cycle;

  function new(virtual blh_part_if vif);
    this.vif = vif;
    foreach (divider[p]) divider[p] = 2;
  endfunction

  // Expect a run's shifts at partition p from its next shift pulse
  function void expect_run(int unsigned p, blh_run_model model, bit keep = 0);
    expected[p] = model;
    checking[p] = 1;
    shift_index[p] = 0;
    keep_unloads[p] = keep;
    aborted[p] = 0;
    ending[p] = 0;
    unloads[p].delete();
  endfunction

  // Note an abort input for p; shift pulses after its latency are errors
  function void note_abort(int unsigned p);
    if (aborted[p]) return;
    aborted[p] = 1;
    aborted_at[p] = cycle;
  endfunction

  // Stop checking p; return the number of shifts seen
  function int unsigned stop(int unsigned p);
    checking[p] = 0;
    return shift_index[p];
  endfunction

  // Check that every expected shift came
  function void check_complete(int unsigned p);
    if (expected[p] == null) return;
    if (shift_index[p] != expected[p].shifts.size()) begin
      blh_top_log::error($sformatf(
                         "partition %0d: %0d shift pulses, model expects %0d",
                         p,
                         shift_index[p],
                         expected[p].shifts.size()
                         ));
    end
  endfunction

  // Record a BUDGET write; the old value stays allowed while holds settle
  function void budget_write(longint unsigned value);
    // A second decrease before the first has settled keeps the older ceiling
    if (cycle - budget_written >= budget_settle || budget_grace < budget_now) begin
      budget_grace = budget_now;
    end
    if (value > budget_grace) budget_grace = value;
    budget_now = value;
    budget_written = cycle;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      cycle++;
      sample ();
    end
  endtask

  protected function void sample ();
    longint unsigned activity;
    longint unsigned allowed;
    activity = 0;
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (vif.shift_pulse[p]) begin
        if (checking[p]) check_shift(p);
        last_shift[p] = cycle;
        shifted[p] = 1;
      end
      if (shifted[p] && vif.scan_en[p] && cycle - last_shift[p] < divider[p]) activity += cost[p];
      if (!vif.scan_en[p]) shifted[p] = 0;
    end

    // Sum the costs of shifting partitions against the budget
    if (activity > peak_activity) peak_activity = activity;
    allowed = (cycle - budget_written < budget_settle) ? budget_grace : budget_now;
    last_activity = activity;
    last_allowed = allowed;
    if (budget_check && activity > allowed) begin
      budget_errors++;
      blh_top_log::error($sformatf("shift activity %0d above the budget %0d", activity, allowed));
    end

    // Keep the capture dump of partition 0
    if (keep_dumps && vif.dump_valid) begin
      blh_chain_bits_t loaded  [$];
      blh_chain_bits_t captured[$];
      for (int unsigned j = 0; j < dump_length; j++) begin
        blh_chain_bits_t load_bits;
        blh_chain_bits_t capture_bits;
        for (int unsigned c = 0; c < CHAINS; c++) begin
          load_bits[c] = vif.dump_loaded[c][j];
          capture_bits[c] = vif.dump_captured[c][j];
        end
        loaded.push_back(load_bits);
        captured.push_back(capture_bits);
      end
      dump_windows.push_back(vif.dump_window);
      dump_loaded.push_back(loaded);
      dump_captured.push_back(captured);
    end
  endfunction

  protected function void check_shift(int unsigned p);
    blh_model_shift_t item;
    blh_chain_bits_t seen;
    int unsigned index = shift_index[p];
    seen = vif.scan_in[p];
    if (aborted[p] && cycle - aborted_at[p] > abort_latency) begin
      blh_top_log::error(
          $sformatf(
          "partition %0d: shift pulse %0d cycles after the abort input", p, cycle - aborted_at[p]));
      checking[p] = 0;
      return;
    end
    if (keep_unloads[p]) unloads[p].push_back(vif.scan_out[p]);
    shift_index[p]++;

    // scan_in is not specified from the abort input on, and a window already
    // open when the exit starts completes with scan_in at 0. The reset that
    // follows discards what either shifted.
    if (ending[p] || aborted[p]) return;
    if (index >= expected[p].shifts.size()) begin
      if (index == expected[p].shifts.size()) begin
        blh_top_log::error($sformatf(
                           "partition %0d: shift pulse %0d beyond the model's %0d",
                           p,
                           index,
                           expected[p].shifts.size()
                           ));
      end
      return;
    end
    item = expected[p].shifts[index];
    if (seen != item.scan_in || vif.tp_en[p] != item.tp_en) begin
      shift_errors[p]++;
      if (shift_errors[p] <= 4) begin
        blh_top_log::error($sformatf(
                           "partition %0d shift %0d (pass %0d interval %0d pattern %0d shift %0d): scan_in %h tp_en %h, model %h tp_en %h",
                           p,
                           index,
                           item.pass,
                           item.interval,
                           item.pattern,
                           item.shift,
                           seen,
                           vif.tp_en[p],
                           item.scan_in,
                           item.tp_en
                           ));
      end
    end
  endfunction
endclass
