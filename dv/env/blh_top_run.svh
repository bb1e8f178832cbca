// Run description

// One partition's configuration and table with its faults, the reference
// model of the run and the expected outcome
class blh_top_run;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;

  int unsigned partition;
  blh_run_config cfg;
  blh_interval_entry entries[$];
  blh_part_capture_model part;
  blh_run_model model;
  bit [31:0] expected_crc;

  // Generic partition faults
  blh_chain_bits_t x_chains;
  bit defect_enable;
  int unsigned defect_chain;
  int unsigned defect_position;
  int defect_window = -1;
  int defect_rerun_window = -1;
  bit [15:0] golden_flip;

  // ATE input
  blh_ate_pattern ate_patterns[$];
  blh_chain_bits_t ate_final_mask;
  blh_ate_word_t ate_stream[$];
  int unsigned ate_mask_percent = 20;

  function new(int unsigned partition);
    this.partition = partition;
    cfg = new();
    x_chains = '0;
    golden_flip = '0;
    ate_final_mask = '0;
  endfunction

  static function bit [63:0] random64();
    bit [63:0] value;
    value = {$urandom, $urandom};
    return (value == 0) ? 64'h1 : value;
  endfunction

  // Fill the table with random entries
  function void random_table(int unsigned intervals, int unsigned min_patterns,
                             int unsigned max_patterns, bit random_controls = 1);
    entries.delete();
    cfg.intervals = intervals;
    for (int unsigned k = 0; k < intervals; k++) begin
      blh_interval_entry entry = new();
      entry.seed = random64();
      entry.patterns = min_patterns + ($urandom % (max_patterns - min_patterns + 1));
      if (random_controls) begin
        entry.tp_en = 8'($urandom);
        entry.weight_en = 1'($urandom);
        entry.hold_threshold = ($urandom % 2) ? 4'($urandom) : 4'h0;
      end
      entries.push_back(entry);
    end
  endfunction

  function void random_weights();
    for (int unsigned g = 0; g < CHAINS / 8; g++) cfg.weight[g] = 4'($urandom);
  endfunction

  function int unsigned total_patterns();
    total_patterns = 0;
    for (int unsigned k = 0; k < cfg.intervals; k++) total_patterns += entries[k].patterns;
  endfunction

  protected function blh_generic_part_model generic(int rerun_window, bit faults);
    blh_generic_part_model value = new();
    for (int unsigned c = 0; c < CHAINS; c++) if (x_chains[c]) value.add_x_source(c);
    if (faults && defect_enable) begin
      value.set_defect(defect_chain, defect_position, defect_window, rerun_window);
    end
    return value;
  endfunction

  // Goldens from the fault-free partition, then the expected run and CRC
  function void compute();
    blh_run_model clean_run;
    if (cfg.ate_mode) begin
      if (part == null) part = generic(-1, 1);
      model = new(cfg, entries, part, partition);
      model.random_ate_patterns(ate_patterns, ate_mask_percent);
      ate_final_mask = blh_run_model::random_mask(ate_mask_percent);
      model.ate_stream(ate_patterns, ate_final_mask, ate_stream);
      model.run_ate(ate_patterns, ate_final_mask);
      expected_crc = model.table_crc();
      return;
    end
    clean_run = new(cfg, entries, (part != null) ? part : generic(-1, 0), partition);
    clean_run.run_bist();
    for (int unsigned k = 0; k < cfg.intervals; k++) begin
      entries[k].golden = clean_run.signature[k];
      if (golden_flip[k]) entries[k].golden ^= 64'h1 << ($urandom % 64);
    end
    if (part != null) begin
      model = new(cfg, entries, part, partition);
      model.run_bist();
    end else begin
      model = new(cfg, entries, generic(-1, 1), partition);
      model.run_bist();
      defect_rerun_window = -1;
      if (defect_enable && defect_window >= 0) begin
        defect_rerun_window = model.rerun_window_of(defect_window);
        model = new(cfg, entries, generic(defect_rerun_window, 1), partition);
        model.run_bist();
      end
    end
    expected_crc = model.table_crc();
  endfunction

  // Timing fields for the invariant checker
  function blh_tb_timing_cfg_t timing();
    blh_tb_timing_cfg_t value;
    value = '0;
    value.divider = 4'(cfg.divider);
    value.chain_len = TB_LENGTH_W'(cfg.chain_length);
    value.dead_pre = 4'(cfg.dead_pre);
    value.dead_post = 4'(cfg.dead_post);
    value.se_depth = 2'(cfg.se_depth);
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      value.pulses[d]  = 3'(cfg.pulses[d]);
      value.stagger[d] = 4'(cfg.stagger[d]);
      value.ratio[d]   = 2'(cfg.ratio_code[d]);
    end

    // Free the loads after the first failing compare from exact timing
    if (model != null && model.fail_bitmap != '0) begin
      int unsigned loads = 1;
      for (int unsigned k = 0; k <= model.lowest_fail(); k++) loads += entries[k].patterns;
      value.record_load = TB_LOAD_W'(loads);
    end

    // Free them from the first interval boundary that may come before its
    // table entry has arrived, where the specification sets no timing
    if (!cfg.ate_mode) begin
      blh_timing_model window = new();
      int unsigned loads = 0;
      window.from_config(cfg);
      for (int unsigned k = 0; k + 1 < cfg.intervals; k++) begin
        int unsigned cycles = entries[k].patterns *
            ((cfg.chain_length - 1) * cfg.divider + window.next_shift());
        loads += entries[k].patterns;
        if (cycles < prefetch_bound()) begin
          if (value.record_load == '0 || loads < value.record_load) begin
            value.record_load = TB_LOAD_W'(loads);
          end
          break;
        end
      end
    end
    return value;
  endfunction

  // Cycles of an interval above which the next table entry is taken to have
  // arrived at its boundary: the reach stages and the fabric's port flops
  // both ways, one read per slice in turn, one 16-entry snapshot ahead of it,
  // and 3 cycles of table read
  static function int unsigned prefetch_bound();
    return blh_pkg::FABRIC_ROUND_TRIP - 2 + blh_build_pkg::NUM_PARTITIONS +
        blh_pkg::MAX_INTERVALS + 3;
  endfunction

  // Partition knobs that make the generic partition match the model
  function void apply_knobs(ref blh_tb_part_knobs_t knobs);
    knobs.chain_len = TB_LENGTH_W'(cfg.chain_length);
    knobs.x_chains  = x_chains;
    knobs.se_depth  = 2'(cfg.se_depth);
    for (int unsigned slot = 0; slot < DEFECT_SLOTS; slot++) knobs.defect[slot] = '0;
    if (defect_enable && defect_window >= 0) begin
      knobs.defect[0].enable = 1'b1;
      knobs.defect[0].chain = TB_CHAIN_IDX_W'(defect_chain);
      knobs.defect[0].position = TB_POSITION_W'(defect_position);
      knobs.defect[0].window = 32'(defect_window);
      if (defect_rerun_window >= 0) begin
        knobs.defect[1] = knobs.defect[0];
        knobs.defect[1].window = 32'(int'(total_patterns()) + defect_rerun_window);
      end
    end
  endfunction
endclass
