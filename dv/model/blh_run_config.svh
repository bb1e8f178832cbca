// Run configuration and interval table

// One interval table entry
class blh_interval_entry;
  bit [63:0] seed;
  bit [63:0] golden;
  int unsigned patterns = 1;
  bit [7:0] tp_en;
  bit weight_en;
  bit [3:0] hold_threshold;

  // Make an entry; patterns is 1 to 4096
  function new(bit [63:0] seed = 0, bit [63:0] golden = 0, int unsigned patterns = 1,
               bit [7:0] tp_en = 0, bit weight_en = 0, bit [3:0] hold_threshold = 0);
    this.seed = seed;
    this.golden = golden;
    this.patterns = patterns;
    this.tp_en = tp_en;
    this.weight_en = weight_en;
    this.hold_threshold = hold_threshold;
  endfunction

  // CONTROL part as written to the table, bits 31:25 zero
  function bit [31:0] control_word();
    bit [31:0] word;
    word = 0;
    word[11:0] = 12'(patterns - 1);
    word[19:12] = tp_en;
    word[20] = weight_en;
    word[24:21] = hold_threshold;
    return word;
  endfunction

  // Table part at byte offset 00h to 10h of the entry
  function bit [31:0] part_word(int unsigned offset);
    case (offset)
      'h00: return seed[31:0];
      'h04: return seed[63:32];
      'h08: return golden[31:0];
      'h0C: return golden[63:32];
      default: return control_word();
    endcase
  endfunction

  // Set the fields from a CONTROL word
  function void set_control(bit [31:0] word);
    patterns = int'(word[11:0]) + 1;
    tp_en = word[19:12];
    weight_en = word[20];
    hold_threshold = word[24:21];
  endfunction

  // Copy of this entry
  function blh_interval_entry copy();
    copy = new(seed, golden, patterns, tp_en, weight_en, hold_threshold);
  endfunction
endclass

// Run configuration, one field per register field of the partition window
class blh_run_config;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;
  localparam int unsigned WEIGHT_GROUPS = CHAINS / 8;

  // Depth given to every new configuration, so a test can run an existing
  // flow at another depth
  static int unsigned default_se_depth = 0;

  bit ate_mode;
  bit diag_en;
  bit diag_first_only;
  int unsigned intervals = 1;
  int unsigned divider = 2;
  int unsigned chain_length = 1;
  int unsigned dead_pre = 1;
  int unsigned dead_post = 1;
  int unsigned se_depth;
  int unsigned pulses[DOMAINS];
  int unsigned stagger[DOMAINS];
  int unsigned ratio_code[DOMAINS];
  int unsigned ate_base;
  int unsigned ate_count_code;
  int unsigned ate_init_cycles;
  blh_chain_bits_t chain_mask;
  bit [3:0] weight[WEIGHT_GROUPS];

  // Make a configuration with the register reset values
  function new();
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      pulses[d] = 1;
      stagger[d] = d;
      ratio_code[d] = 0;
    end
    foreach (weight[g]) weight[g] = 0;
    chain_mask = '0;
    se_depth   = default_se_depth;
  endfunction

  // Domain ratio from its code, 0 for the illegal code 3
  function int unsigned ratio(int unsigned domain);
    case (ratio_code[domain])
      0: return 1;
      1: return 2;
      2: return 4;
      default: return 0;
    endcase
  endfunction

  // Largest ratio among the domains
  function int unsigned max_ratio();
    max_ratio = 1;
    for (int unsigned d = 0; d < DOMAINS; d++) if (ratio(d) > max_ratio) max_ratio = ratio(d);
  endfunction

  // Owned ATE groups and width W
  function int unsigned ate_groups();
    return 1 << ate_count_code;
  endfunction

  function int unsigned ate_width();
    return 8 * ate_groups();
  endfunction

  // Mask words per ATE unload, C / W
  function int unsigned ate_mask_words();
    return CHAINS / ate_width();
  endfunction

  // Return 1 if the snapshot must end with CONFIG; owner_enable and
  // owner_partition give ATE_OWNER of every group
  function bit config_error(int unsigned partition, bit owner_enable[] = '{},
                            int unsigned owner_partition[] = '{});
    int unsigned groups;
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      if (ratio_code[d] > 2) return 1;
      if (pulses[d] > 4) return 1;
    end
    if (divider % max_ratio() != 0) return 1;
    if (!ate_mode) return 0;
    if (ate_count_code > 2) return 1;
    groups = ate_groups();
    if (groups > blh_build_pkg::NUM_CHANNELS / 8) return 1;
    if (ate_base % groups != 0) return 1;
    if (ate_base + groups > blh_build_pkg::NUM_CHANNELS / 8) return 1;
    for (int unsigned g = ate_base; g < ate_base + groups; g++) begin
      if (g >= owner_enable.size() || g >= owner_partition.size()) return 1;
      if (!owner_enable[g] || owner_partition[g] != partition) return 1;
    end
    return 0;
  endfunction

  // Register word at a partition window offset
  function bit [31:0] reg_word(int unsigned offset);
    bit [31:0] word;
    word = 0;
    if (offset >= 'h40 && offset < 'h40 + 4 * (CHAINS / 32)) begin
      return chain_mask[32*((offset-'h40)/4)+:32];
    end
    if (offset >= 'h60 && offset < 'h60 + 4 * (CHAINS / 64)) begin
      for (int unsigned i = 0; i < 8; i++) word[4*i+:4] = weight[8*((offset-'h60)/4)+i];
      return word;
    end
    case (offset)
      'h00: begin
        word[0] = ate_mode;
        word[1] = diag_en;
        word[2] = diag_first_only;
        word[7:4] = 4'(intervals - 1);
        word[10:8] = 3'(divider - 1);
        word[22:16] = 7'(chain_length - 1);
      end
      'h04: begin
        word[3:0] = 4'(dead_pre);
        word[7:4] = 4'(dead_post);
        word[9:8] = 2'(se_depth);
      end
      'h08: for (int unsigned d = 0; d < DOMAINS; d++) word[3*d+:3] = 3'(pulses[d]);
      'h0C: for (int unsigned d = 0; d < DOMAINS; d++) word[4*d+:4] = 4'(stagger[d]);
      'h10: for (int unsigned d = 0; d < DOMAINS; d++) word[2*d+:2] = 2'(ratio_code[d]);
      'h14: begin
        word[1:0]  = 2'(ate_base);
        word[5:4]  = 2'(ate_count_code);
        word[11:8] = 4'(ate_init_cycles);
      end
      default: word = 0;
    endcase
    return word;
  endfunction

  // Window offsets that reg_word fills, in write order
  function void reg_offsets(ref int unsigned offsets[$]);
    offsets = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14};
    for (int unsigned w = 0; w < CHAINS / 32; w++) offsets.push_back('h40 + 4 * w);
    for (int unsigned w = 0; w < CHAINS / 64; w++) offsets.push_back('h60 + 4 * w);
  endfunction

  // Copy of this configuration
  function blh_run_config copy();
    copy = new();
    copy.ate_mode = ate_mode;
    copy.diag_en = diag_en;
    copy.diag_first_only = diag_first_only;
    copy.intervals = intervals;
    copy.divider = divider;
    copy.chain_length = chain_length;
    copy.dead_pre = dead_pre;
    copy.dead_post = dead_post;
    copy.se_depth = se_depth;
    copy.pulses = pulses;
    copy.stagger = stagger;
    copy.ratio_code = ratio_code;
    copy.ate_base = ate_base;
    copy.ate_count_code = ate_count_code;
    copy.ate_init_cycles = ate_init_cycles;
    copy.chain_mask = chain_mask;
    copy.weight = weight;
  endfunction
endclass

// ATE input of one pattern
class blh_ate_pattern;
  blh_ate_word_t   init_words  [$];
  blh_ate_word_t   shift_words [$];
  // Chains masked in the unload that runs during this pattern's load
  blh_chain_bits_t unload_mask;

  // Fill the words with random data of the owned width
  function void randomize_words(int unsigned width, int unsigned init_cycles,
                                int unsigned chain_length);
    blh_ate_word_t keep;
    keep = '0;
    for (int unsigned b = 0; b < width; b++) keep[b] = 1'b1;
    init_words.delete();
    shift_words.delete();
    for (int unsigned i = 0; i < init_cycles; i++) init_words.push_back(random_word() & keep);
    for (int unsigned i = 0; i < chain_length; i++) shift_words.push_back(random_word() & keep);
  endfunction

  static function blh_ate_word_t random_word();
    blh_ate_word_t word;
    for (int unsigned b = 0; b < $bits(word); b++) word[b] = 1'($urandom);
    return word;
  endfunction
endclass
