// PRPG and decompressor

// Ring generator, hold register, phase shifter and weighting of one slice
class blh_prpg_model;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned WEIGHT_GROUPS = CHAINS / 8;

  bit [63:0] ring;
  bit [63:0] hold;
  bit [3:0] hold_threshold;
  bit weight_en;
  bit [3:0] weight[WEIGHT_GROUPS];
  // Steps since the last reseed or ATE clear
  int unsigned steps;

  // Weight code masks, one bit per chain
  protected blh_chain_bits_t code_mask[5];

  function new();
    foreach (weight[g]) weight[g] = 0;
    update_masks();
  endfunction

  // Set the weight codes of every group of 8 chains
  function void set_weights(bit [3:0] codes[WEIGHT_GROUPS]);
    weight = codes;
    update_masks();
  endfunction

  protected function void update_masks();
    foreach (code_mask[i]) code_mask[i] = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (weight[c/8] <= 4) code_mask[int'(weight[c/8])][c] = 1'b1;
      else code_mask[0][c] = 1'b1;
    end
  endfunction

  // Load R and H with an interval's seed and take its control fields
  function void reseed(bit [63:0] seed, bit [3:0] hold_threshold, bit weight_en);
    ring = seed;
    hold = seed;
    this.hold_threshold = hold_threshold;
    this.weight_en = weight_en;
    steps = 0;
  endfunction

  // Advance the ring generator once, without injection
  static function bit [63:0] ring_next(bit [63:0] state);
    bit [63:0] next;
    for (int unsigned i = 0; i < 64; i++) next[(i+1)%64] = state[i];
    next[9] ^= state[3];
    next[26] ^= state[13];
    next[29] ^= state[13];
    next[55] ^= state[49];
    return next;
  endfunction

  // Rotate so that bit i takes bit (i + amount) mod 64
  static function bit [63:0] rotate_down(bit [63:0] value, int unsigned amount);
    int unsigned shift = amount % 64;
    if (shift == 0) return value;
    return (value >> shift) | (value << (64 - shift));
  endfunction

  // Phase shifter output PS(c) for every chain from a hold value; C is a
  // multiple of 64 in both builds
  static function blh_chain_bits_t phase_shift(bit [63:0] source);
    blh_chain_bits_t bits;
    for (int unsigned block = 0; block < CHAINS / 64; block++) begin
      bits[64*block+:64] = source ^ rotate_down(source, 21 + 2 * block) ^
          rotate_down(source, 43 + 5 * block);
    end
    return bits;
  endfunction

  // Weighted bit for every chain, neighbours taken modulo C
  function blh_chain_bits_t weighted(blh_chain_bits_t ps);
    blh_chain_bits_t next1;
    blh_chain_bits_t next2;
    next1 = (ps >> 1) | (ps << (CHAINS - 1));
    next2 = (ps >> 2) | (ps << (CHAINS - 2));
    return (ps & code_mask[0]) | (ps & next1 & code_mask[1]) | ((ps | next1) & code_mask[2]) |
        (ps & next1 & next2 & code_mask[3]) | ((ps | next1 | next2) & code_mask[4]);
  endfunction

  // Take one BIST step and return the scan_in bits of that load shift
  function blh_chain_bits_t step_bist();
    ring = ring_next(ring);
    if (hold_threshold == 0 || ring[3:0] >= hold_threshold) hold = ring;
    steps++;
    return weight_en ? weighted(phase_shift(hold)) : phase_shift(hold);
  endfunction

  // Clear R at the start of an ATE pattern
  function void clear();
    ring  = '0;
    hold  = '0;
    steps = 0;
  endfunction

  // Take one ATE step with an input word of the owned width, and return
  // the phase shifter bits of the new state
  function blh_chain_bits_t step_ate(blh_ate_word_t word, int unsigned width);
    ring = ring_next(ring);
    for (int unsigned k = 0; k < width; k++) ring[(2*k+1)%64] ^= word[k];
    hold = ring;
    steps++;
    return phase_shift(ring);
  endfunction
endclass
