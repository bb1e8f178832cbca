// Random run configuration

// Request sources of a partition's runs
typedef enum int unsigned {
  SOURCE_SM,
  SOURCE_SOFTWARE,
  SOURCE_KEYON,
  SOURCE_TIMER
} blh_top_source_e;

// One partition's run settings drawn over the legal space of the window and
// table registers. Only scalars are randomized, because Verilator's
// randomize() mishandles array sizes and is slow; post_randomize fills the
// per-domain, per-group and per-interval values.
class blh_top_rand_cfg;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;
  localparam int unsigned MAX_LENGTH = blh_build_pkg::MAX_CHAIN_LEN;

  // Limits that keep one run short enough for simulation
  int unsigned max_run_patterns = 12;
  int unsigned max_length = 12;
  int unsigned max_se_depth = 3;
  int unsigned max_cost = 8;

  rand int unsigned divider;
  rand int unsigned max_ratio_code;
  rand int unsigned dead_pre;
  rand int unsigned dead_post;
  rand int unsigned chain_length;
  rand int unsigned intervals;
  rand int unsigned run_patterns;
  rand int unsigned se_depth;
  rand int unsigned cost;
  rand int unsigned priority_level;
  rand blh_top_source_e source;
  rand int unsigned mask_percent;
  rand bit long_stagger;
  // Selectors that weight the draws, because Verilator's dist is unreliable
  rand bit [1:0] dead_select;
  rand bit [1:0] interval_select;
  rand bit mask_select;
  rand bit [3:0] error_select;

  // Filled by post_randomize
  bit golden_error;
  bit crc_error;
  bit config_error;
  int unsigned ratio_code[DOMAINS];
  int unsigned pulses[DOMAINS];
  int unsigned stagger[DOMAINS];
  blh_chain_bits_t chain_mask;
  bit [3:0] weight[CHAINS/8];
  blh_interval_entry entries[$];
  bit [15:0] golden_flip;

  constraint c_divider {
    divider inside {[1 : 8]};
    max_ratio_code inside {[0 : 2]};
    (max_ratio_code == 1) -> (divider inside {2, 4, 6, 8});
    (max_ratio_code == 2) -> (divider inside {4, 8});
  }

  constraint c_dead {
    dead_pre inside {[0 : 15]};
    dead_post inside {[0 : 15]};
    (dead_select != 0) -> (dead_pre <= 3 && dead_post <= 3);
  }

  constraint c_size {
    chain_length inside {[1 : MAX_LENGTH]};
    chain_length <= max_length;
    intervals inside {[1 : 16]};
    run_patterns inside {[1 : max_run_patterns]};
    intervals <= run_patterns;
    (interval_select != 0) -> (intervals <= 3);
  }

  constraint c_depth {
    se_depth inside {[0 : 3]};
    se_depth <= max_se_depth;
  }

  constraint c_scheduling {
    cost inside {[1 : 255]};
    cost <= max_cost;
    priority_level inside {[0 : 3]};
    source inside {SOURCE_SM, SOURCE_SOFTWARE, SOURCE_KEYON, SOURCE_TIMER};
  }

  constraint c_masks {
    mask_percent <= 30;
    (!mask_select) -> (mask_percent == 0);
  }

  function void post_randomize();
    int unsigned top_domain;
    int unsigned left;
    bit pulsing = 0;

    // Make about one run in five fail, and a few break the CRC or the configuration
    golden_error = error_select < 3;
    crc_error = error_select == 3;
    config_error = error_select == 4;

    // Give every domain a ratio the divider allows, one of them the largest
    top_domain = $urandom % DOMAINS;
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      ratio_code[d] = (d == top_domain) ? max_ratio_code : $urandom % (max_ratio_code + 1);
      pulses[d] = $urandom % 5;
      stagger[d] = long_stagger ? $urandom % 16 : $urandom % 4;
      if (pulses[d] != 0) pulsing = 1;
    end
    if (!pulsing) pulses[$urandom%DOMAINS] = 1 + $urandom % 4;

    // Draw masks and weights
    chain_mask = blh_run_model::random_mask(mask_percent);
    foreach (weight[g]) weight[g] = 4'($urandom);

    // Split the run's patterns over the intervals, at least one each
    entries.delete();
    left = run_patterns - intervals;
    for (int unsigned k = 0; k < intervals; k++) begin
      int unsigned extra = (k == intervals - 1) ? left : $urandom % (left + 1);
      blh_interval_entry entry = new();
      entry.seed = blh_top_run::random64();
      entry.patterns = 1 + extra;
      entry.tp_en = 8'($urandom);
      entry.weight_en = 1'($urandom);
      entry.hold_threshold = ($urandom % 2) ? 4'($urandom) : 4'h0;
      left -= extra;
      entries.push_back(entry);
    end

    // Flip one golden bit in a random interval to make the run fail
    golden_flip = '0;
    if (golden_error) golden_flip[$urandom%intervals] = 1'b1;
  endfunction

  // Build the run of partition p from the drawn settings
  function blh_top_run make_run(int unsigned partition);
    blh_top_run run = new(partition);
    run.cfg.divider = divider;
    run.cfg.dead_pre = dead_pre;
    run.cfg.dead_post = dead_post;
    run.cfg.chain_length = chain_length;
    run.cfg.intervals = intervals;
    run.cfg.se_depth = se_depth;
    run.cfg.ratio_code = ratio_code;
    run.cfg.pulses = pulses;
    run.cfg.stagger = stagger;
    run.cfg.chain_mask = chain_mask;
    run.cfg.weight = weight;
    foreach (entries[k]) run.entries.push_back(entries[k].copy());
    run.golden_flip = golden_flip;
    run.compute();

    // Break the configuration after the model has run, with an illegal ratio
    // code or a divider that is not a multiple of the 1:4 domain
    if (config_error) begin
      if ($urandom % 2) begin
        run.cfg.ratio_code[$urandom%DOMAINS] = 3;
      end else begin
        run.cfg.ratio_code[0] = 2;
        run.cfg.divider = 2 + 4 * ($urandom % 2);
      end
    end
    if (crc_error) run.expected_crc ^= 32'h1 << ($urandom % 32);
    return run;
  endfunction

  function string describe();
    string flags = "";
    if (golden_error) flags = {flags, ", golden flipped"};
    if (crc_error) flags = {flags, ", wrong EXPECTED_CRC"};
    if (config_error) flags = {flags, ", illegal configuration"};
    return $sformatf(
        "length %0d divider %0d ratio codes %p pulses %p stagger %p dead %0d/%0d depth %0d, %0d intervals %0d patterns, cost %0d prio %0d, %s%s",
        chain_length,
        divider,
        ratio_code,
        pulses,
        stagger,
        dead_pre,
        dead_post,
        se_depth,
        intervals,
        run_patterns,
        cost,
        priority_level,
        source.name(),
        flags);
  endfunction
endclass
