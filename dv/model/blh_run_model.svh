// Run model

// Expected partition stimulus, signatures, results and fail records of one
// run. Set cfg, entries and part, call run_bist or run_ate, then read the
// results below. With keep_shifts 0 the per-shift scan_in list is not kept.
class blh_run_model;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;
  localparam int unsigned INTERVALS = blh_pkg::MAX_INTERVALS;

  blh_run_config cfg;
  blh_interval_entry entries[$];
  blh_part_capture_model part;
  int unsigned partition;
  bit keep_shifts = 1;

  // Every shift pulse of the run in order, flush and reruns included
  blh_model_shift_t shifts[$];
  // Signature of every interval of the normal pass and its unknown bits
  blh_signature_t signature[INTERVALS];
  blh_signature_t signature_unknown[INTERVALS];
  bit [INTERVALS-1:0] fail_bitmap;
  blh_model_result_e result;
  // Interval and pattern records in the order the slice sends them
  blh_model_record_t records[$];
  // Intervals rerun for diagnosis, in rerun order
  int unsigned rerun_intervals[$];
  // Expected ATE output words in stream order
  blh_model_ate_out_t ate_out[$];
  int unsigned normal_windows;
  int unsigned rerun_windows;
  int unsigned shift_count;

  protected blh_prpg_model prpg;
  protected blh_compactor_model compactor;
  protected blh_misr_model misr;
  protected blh_scan_state state;
  // Chain contents between captures, [position][chain]
  protected blh_chain_bits_t chain_value[blh_scan_state::MAX_LENGTH];
  protected blh_chain_bits_t chain_unknown[blh_scan_state::MAX_LENGTH];

  function new(blh_run_config cfg = null, blh_interval_entry entries[$] = '{},
               blh_part_capture_model part = null, int unsigned partition = 0);
    this.cfg = cfg;
    this.entries = entries;
    this.part = part;
    this.partition = partition;
    prpg = new();
    compactor = new();
    misr = new();
  endfunction

  // Patterns of the whole run
  function int unsigned total_patterns();
    total_patterns = 0;
    for (int unsigned k = 0; k < cfg.intervals; k++) total_patterns += entries[k].patterns;
  endfunction

  // Normal-pass capture window of a pattern
  function int unsigned window_of(int unsigned interval, int unsigned pattern);
    window_of = pattern;
    for (int unsigned k = 0; k < interval; k++) window_of += entries[k].patterns;
  endfunction

  // Rerun window that replays a normal-pass window, -1 if none; valid after run_bist
  function int rerun_window_of(int unsigned window);
    int unsigned interval = 0;
    int unsigned first = 0;
    int unsigned rerun_first = 0;
    while (interval < cfg.intervals && window >= first + entries[interval].patterns) begin
      first += entries[interval].patterns;
      interval++;
    end
    if (interval >= cfg.intervals) return -1;
    foreach (rerun_intervals[i]) begin
      if (rerun_intervals[i] == interval) return int'(rerun_first + window - first);
      rerun_first += entries[rerun_intervals[i]].patterns;
    end
    return -1;
  endfunction

  // EXPECTED_CRC that matches the table
  function bit [31:0] table_crc();
    return blh_crc32c_model::of_table(entries, cfg.intervals);
  endfunction

  // Per-pattern overhead beyond shift from the timing fields
  function int overhead();
    blh_timing_model timing = new();
    timing.from_config(cfg);
    return timing.overhead();
  endfunction

  // Lowest failing interval, 0 if none
  function int unsigned lowest_fail();
    for (int unsigned k = 0; k < INTERVALS; k++) if (fail_bitmap[k]) return k;
    return 0;
  endfunction

  // Run end code given EXPECTED_CRC and the ATE owners; valid after a run
  function blh_model_result_e outcome(bit [31:0] expected_crc, bit owner_enable[] = '{},
                                      int unsigned owner_partition[] = '{});
    if (cfg.config_error(partition, owner_enable, owner_partition)) return MODEL_CONFIG;
    if (expected_crc != table_crc()) return MODEL_CRC;
    return result;
  endfunction

  protected function void clear_results();
    shifts.delete();
    records.delete();
    rerun_intervals.delete();
    ate_out.delete();
    foreach (signature[k]) begin
      signature[k] = '0;
      signature_unknown[k] = '0;
    end
    fail_bitmap = '0;
    result = MODEL_PASS;
    normal_windows = 0;
    rerun_windows = 0;
    shift_count = 0;
    state = new(cfg.chain_length);
    state.get_arrays(chain_value, chain_unknown);
    prpg.set_weights(cfg.weight);
    misr.clear();
  endfunction

  protected function void add_shift(blh_model_pass_e pass, int unsigned interval,
                                    int unsigned pattern, int unsigned shift, bit [7:0] tp_en,
                                    blh_chain_bits_t scan_in);
    blh_model_shift_t item;
    shift_count++;
    if (!keep_shifts) return;
    item.pass = pass;
    item.interval = interval;
    item.pattern = pattern;
    item.shift = shift;
    item.tp_en = tp_en;
    item.scan_in = scan_in;
    shifts.push_back(item);
  endfunction

  // Unload position j into the MISR, then load scan_in there
  protected function void shift_bist(int unsigned j, bit counted, blh_chain_bits_t scan_in);
    if (counted) begin
      blh_lane_bits_t lanes_unknown = '0;
      if (chain_unknown[j] != 0) begin
        lanes_unknown = compactor.compact_unknown(chain_unknown[j], cfg.chain_mask);
      end
      misr.step(compactor.compact(chain_value[j], cfg.chain_mask), lanes_unknown);
    end
    chain_value[j]   = scan_in;
    chain_unknown[j] = '0;
  endfunction

  protected function void capture(int unsigned interval, int unsigned pattern, bit rerun);
    blh_capture_ctx_t ctx;
    ctx.rerun = rerun;
    ctx.window = rerun ? rerun_windows : normal_windows;
    ctx.interval = interval;
    ctx.pattern = pattern;
    state.set_arrays(chain_value, chain_unknown);
    part.capture(state, entries[interval].tp_en, cfg.pulses, ctx);
    state.get_arrays(chain_value, chain_unknown);
    if (rerun) rerun_windows++;
    else normal_windows++;
  endfunction

  // Compare interval k with its golden signature and clear the MISR
  protected function void compare(int unsigned interval);
    blh_model_record_t record;
    signature[interval] = misr.state;
    signature_unknown[interval] = misr.unknown;
    if (!misr.known() || misr.state != entries[interval].golden) begin
      fail_bitmap[interval] = 1'b1;
      record.kind = 0;
      record.partition = partition;
      record.interval = interval;
      record.pattern = 0;
      record.expected = entries[interval].golden;
      record.actual = misr.state;
      record.actual_unknown = misr.unknown;
      records.push_back(record);
    end
    misr.clear();
  endfunction

  // Send the MISR of one rerun unload as a pattern record
  protected function void pattern_record(int unsigned interval, int unsigned pattern);
    blh_model_record_t record;
    record.kind = 1;
    record.partition = partition;
    record.interval = interval;
    record.pattern = pattern;
    record.expected = '0;
    record.actual = misr.state;
    record.actual_unknown = misr.unknown;
    records.push_back(record);
  endfunction

  // Compute a BIST run: normal pass, flush, then diagnosis reruns
  function void run_bist();
    int unsigned length = cfg.chain_length;
    bit have_response = 0;
    int unsigned response_interval = 0;
    int unsigned response_pattern = 0;
    int unsigned last = cfg.intervals - 1;
    clear_results();

    // Run every interval of the normal pass
    for (int unsigned k = 0; k < cfg.intervals; k++) begin
      blh_interval_entry entry = entries[k];
      prpg.reseed(entry.seed, entry.hold_threshold, entry.weight_en);
      for (int unsigned p = 0; p < entry.patterns; p++) begin
        for (int unsigned j = 0; j < length; j++) begin
          blh_chain_bits_t scan_in = prpg.step_bist();
          add_shift(PASS_NORMAL, k, p, j, entry.tp_en, scan_in);
          shift_bist(j, have_response, scan_in);
        end
        if (have_response && response_pattern == entries[response_interval].patterns - 1) begin
          compare(response_interval);
        end
        capture(k, p, 0);
        have_response = 1;
        response_interval = k;
        response_pattern = p;
      end
    end

    // Flush the last response
    for (int unsigned j = 0; j < length; j++) begin
      add_shift(PASS_FLUSH, last, entries[last].patterns, j, entries[last].tp_en, '0);
      shift_bist(j, 1, '0);
    end
    compare(last);
    result = fail_bitmap == 0 ? MODEL_PASS : MODEL_FAIL;

    // Rerun failing intervals with a record per pattern
    if (!cfg.diag_en || fail_bitmap == 0) return;
    for (int unsigned k = 0; k < cfg.intervals; k++) begin
      if (fail_bitmap[k]) begin
        rerun_intervals.push_back(k);
        if (cfg.diag_first_only) break;
      end
    end
    foreach (rerun_intervals[i]) begin
      int unsigned k = rerun_intervals[i];
      blh_interval_entry entry = entries[k];
      prpg.reseed(entry.seed, entry.hold_threshold, entry.weight_en);
      for (int unsigned p = 0; p < entry.patterns; p++) begin
        misr.clear();
        for (int unsigned j = 0; j < length; j++) begin
          blh_chain_bits_t scan_in = prpg.step_bist();
          add_shift(PASS_RERUN, k, p, j, entry.tp_en, scan_in);
          shift_bist(j, p > 0, scan_in);
        end
        if (p > 0) pattern_record(k, p - 1);
        capture(k, p, 1);
      end
      misr.clear();
      for (int unsigned j = 0; j < length; j++) begin
        add_shift(PASS_RERUN_FLUSH, k, entry.patterns, j, entry.tp_en, '0);
        shift_bist(j, 1, '0);
      end
      pattern_record(k, entry.patterns - 1);
    end
  endfunction

  // Mask words of one unload, W bits each
  protected function void push_mask_words(blh_chain_bits_t mask, ref blh_ate_word_t stream[$]);
    int unsigned width = cfg.ate_width();
    for (int unsigned m = 0; m < cfg.ate_mask_words(); m++) begin
      blh_ate_word_t word = '0;
      for (int unsigned b = 0; b < width; b++) word[b] = mask[m*width+b];
      stream.push_back(word);
    end
  endfunction

  // ATE input stream of a run: per pattern the mask words of the unload
  // during its load (none for the first), its init words and its shift
  // words, then the mask words of the final unload
  function void ate_stream(blh_ate_pattern patterns[$], blh_chain_bits_t final_mask,
                           ref blh_ate_word_t stream[$]);
    stream.delete();
    foreach (patterns[g]) begin
      if (g > 0) push_mask_words(patterns[g].unload_mask, stream);
      foreach (patterns[g].init_words[i]) stream.push_back(patterns[g].init_words[i]);
      foreach (patterns[g].shift_words[i]) stream.push_back(patterns[g].shift_words[i]);
    end
    push_mask_words(final_mask, stream);
  endfunction

  // Make random ATE input for every pattern of the run; each chain is
  // masked with the given percentage
  function void random_ate_patterns(ref blh_ate_pattern patterns[$],
                                    input int unsigned mask_percent);
    patterns.delete();
    for (int unsigned g = 0; g < total_patterns(); g++) begin
      blh_ate_pattern pattern = new();
      pattern.randomize_words(cfg.ate_width(), cfg.ate_init_cycles, cfg.chain_length);
      pattern.unload_mask = random_mask(mask_percent);
      patterns.push_back(pattern);
    end
  endfunction

  // Random chain mask
  static function blh_chain_bits_t random_mask(int unsigned percent);
    blh_chain_bits_t mask;
    for (int unsigned c = 0; c < CHAINS; c++) mask[c] = ($urandom % 100) < percent;
    return mask;
  endfunction

  // Unload position j into ATE output word, then load scan_in there
  protected function void shift_ate(int unsigned pattern, int unsigned j, bit counted,
                                    blh_chain_bits_t mask, blh_chain_bits_t scan_in);
    if (counted) begin
      blh_model_ate_out_t item;
      int unsigned width = cfg.ate_width();
      item.pattern = pattern;
      item.shift = j;
      item.word = blh_compactor_model::fold(compactor.compact(chain_value[j], mask), width);
      item.unknown = blh_compactor_model::fold_unknown(
          compactor.compact_unknown(chain_unknown[j], mask), width);
      ate_out.push_back(item);
    end
    chain_value[j]   = scan_in;
    chain_unknown[j] = '0;
  endfunction

  // Compute an ATE run from one input per pattern in run order; ATE output
  // word item.pattern carries that pattern's response
  function void run_ate(blh_ate_pattern patterns[$], blh_chain_bits_t final_mask);
    int unsigned length = cfg.chain_length;
    int unsigned width = cfg.ate_width();
    int unsigned g = 0;
    int unsigned last = cfg.intervals - 1;
    clear_results();
    if (patterns.size() != total_patterns()) begin
      $error("blh_run_model: %0d ATE patterns given, run has %0d", patterns.size(),
             total_patterns());
      return;
    end

    // Load and capture every pattern
    for (int unsigned k = 0; k < cfg.intervals; k++) begin
      for (int unsigned p = 0; p < entries[k].patterns; p++) begin
        blh_ate_pattern pattern = patterns[g];
        prpg.clear();
        foreach (pattern.init_words[i]) void'(prpg.step_ate(pattern.init_words[i], width));
        for (int unsigned j = 0; j < length; j++) begin
          blh_chain_bits_t scan_in = prpg.step_ate(pattern.shift_words[j], width);
          add_shift(PASS_NORMAL, k, p, j, entries[k].tp_en, scan_in);
          shift_ate(g - 1, j, g > 0, pattern.unload_mask, scan_in);
        end
        capture(k, p, 0);
        g++;
      end
    end

    // Flush under the final mask
    for (int unsigned j = 0; j < length; j++) begin
      add_shift(PASS_FLUSH, last, entries[last].patterns, j, entries[last].tp_en, '0);
      shift_ate(g - 1, j, 1, final_mask, '0);
    end
    result = MODEL_PASS;
  endfunction
endclass
