// Slice run description

// A run configuration with its table, partition faults and expected outcome
class blh_slice_run;
  localparam int unsigned CHAINS = NUM_CHAINS;
  localparam int unsigned DOMAINS = NUM_DOMAINS;

  string name;
  int unsigned partition;
  blh_run_config cfg;
  blh_interval_entry entries[$];
  blh_generic_part_model part;
  blh_run_model model;

  // Partition faults
  blh_chain_bits_t x_chains;
  bit defect_enable;
  int unsigned defect_chain;
  int unsigned defect_position;
  int defect_window = -1;
  int defect_rerun_window = -1;
  bit [MAX_INTERVALS-1:0] golden_flip;

  // ATE input and its expected output
  blh_ate_pattern ate_patterns[$];
  blh_chain_bits_t ate_final_mask;
  blh_ate_word_t ate_stream[$];

  function new(string name, int unsigned partition);
    this.name = name;
    this.partition = partition;
    cfg = new();
    x_chains = '0;
    golden_flip = '0;
    ate_final_mask = '0;
  endfunction

  // Return a random 64-bit value
  static function bit [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // Fill the table with random entries
  function void random_table(int unsigned intervals, int unsigned min_patterns,
                             int unsigned max_patterns, bit random_tp = 1, bit random_weight = 0,
                             bit random_hold = 0);
    entries.delete();
    cfg.intervals = intervals;
    for (int unsigned k = 0; k < intervals; k++) begin
      blh_interval_entry entry = new();
      entry.seed = random64();
      if (entry.seed == 0) entry.seed = 64'h1;
      entry.patterns = min_patterns + ($urandom % (max_patterns - min_patterns + 1));
      entry.tp_en = random_tp ? 8'($urandom) : 8'h00;
      entry.weight_en = random_weight ? 1'($urandom) : 1'b0;
      entry.hold_threshold = random_hold ? 4'($urandom) : 4'h0;
      entries.push_back(entry);
    end
  endfunction

  // Return the number of patterns of the run
  function int unsigned total_patterns();
    total_patterns = 0;
    foreach (entries[k]) if (k < cfg.intervals) total_patterns += entries[k].patterns;
  endfunction

  // Build the partition model with the run's faults
  protected function void build_part(int rerun_window);
    part = new();
    for (int unsigned c = 0; c < CHAINS; c++) if (x_chains[c]) part.add_x_source(c);
    if (defect_enable) part.set_defect(defect_chain, defect_position, defect_window, rerun_window);
  endfunction

  // Compute goldens from the fault-free partition, then the expected run
  function void compute();
    blh_generic_part_model clean;
    blh_run_model fault_free;
    clean = new();
    for (int unsigned c = 0; c < CHAINS; c++) if (x_chains[c]) clean.add_x_source(c);

    if (cfg.ate_mode) begin
      build_part(-1);
      model = new(cfg, entries, part, partition);
      model.random_ate_patterns(ate_patterns, 20);
      ate_final_mask = blh_run_model::random_mask(20);
      model.ate_stream(ate_patterns, ate_final_mask, ate_stream);
      model.run_ate(ate_patterns, ate_final_mask);
      return;
    end

    // Take goldens from a fault-free run, flipping the chosen intervals
    fault_free = new(cfg, entries, clean, partition);
    fault_free.run_bist();
    for (int unsigned k = 0; k < cfg.intervals; k++) begin
      entries[k].golden = fault_free.signature[k];
      if (golden_flip[k]) entries[k].golden ^= 64'h1 << ($urandom % 64);
    end

    // Place the defect in the rerun that replays its window
    build_part(-1);
    model = new(cfg, entries, part, partition);
    model.run_bist();
    defect_rerun_window = -1;
    if (defect_enable && defect_window >= 0) begin
      defect_rerun_window = model.rerun_window_of(defect_window);
      build_part(defect_rerun_window);
      model = new(cfg, entries, part, partition);
      model.run_bist();
    end
  endfunction

  // Run registers as the snapshot writes them
  function blh_run_cfg_t run_cfg();
    blh_run_cfg_t value;
    value = '0;
    value.mode = cfg.ate_mode;
    value.diag_en = cfg.diag_en;
    value.diag_first_only = cfg.diag_first_only;
    value.num_intervals_m1 = INTERVAL_W'(cfg.intervals - 1);
    value.divider_m1 = 3'(cfg.divider - 1);
    value.chain_len_m1 = LEN_W'(cfg.chain_length - 1);
    value.dead_pre = 4'(cfg.dead_pre);
    value.dead_post = 4'(cfg.dead_post);
    value.se_depth = 2'(cfg.se_depth);
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      value.pulses[d]  = 3'(cfg.pulses[d]);
      value.stagger[d] = 4'(cfg.stagger[d]);
      value.ratio[d]   = 2'(cfg.ratio_code[d]);
    end
    value.ate_group_base = GROUP_IDX_W'(cfg.ate_base);
    value.ate_group_count_log2 = 2'(cfg.ate_count_code);
    value.ate_init_cycles = 4'(cfg.ate_init_cycles);
    value.chain_mask = cfg.chain_mask;
    for (int unsigned g = 0; g < CHAINS / 8; g++) value.weight[g] = cfg.weight[g];
    return value;
  endfunction

  // Snapshot words of the run registers, word i holding bits 32i+31 to 32i
  function void snap_words(ref bit [31:0] words[$]);
    logic [RUN_CFG_WORDS*32-1:0] flat;
    flat = '0;
    flat[RUN_CFG_W-1:0] = run_cfg();
    words.delete();
    for (int unsigned i = 0; i < RUN_CFG_WORDS; i++) words.push_back(flat[32*i+:32]);
  endfunction

  // Active table entry k as a prefetch reply carries it
  function blh_table_entry_t table_entry(int unsigned k);
    blh_table_entry_t entry;
    entry = '0;
    if (k >= entries.size()) return entry;
    entry.seed = entries[k].seed;
    entry.golden = entries[k].golden;
    entry.ctrl.patterns_m1 = PATTERN_W'(entries[k].patterns - 1);
    entry.ctrl.tp_en = entries[k].tp_en;
    entry.ctrl.weight_en = entries[k].weight_en;
    entry.ctrl.hold_threshold = entries[k].hold_threshold;
    return entry;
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
    return value;
  endfunction

  // Partition knobs that make the partition match the model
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

  // Chain mask with the given percentage of chains masked
  function void random_chain_mask(int unsigned percent);
    cfg.chain_mask = blh_run_model::random_mask(percent);
  endfunction

  // Random weight codes, including the codes that mean 1/2
  function void random_weights();
    for (int unsigned g = 0; g < CHAINS / 8; g++) cfg.weight[g] = 4'($urandom);
  endfunction
endclass
