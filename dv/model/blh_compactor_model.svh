// X-mask and space compactor

// Chain mask, XOR into three lanes per chain, and the ATE fold to width W
class blh_compactor_model;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned LANES = blh_build_pkg::NUM_CHANNELS;
  localparam int unsigned GROUPS = blh_pkg::NUM_GROUPS;

  // Chains that feed each lane
  blh_chain_bits_t lane_chains[LANES];

  function new();
    foreach (lane_chains[l]) lane_chains[l] = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      for (int unsigned k = 0; k < 3; k++) lane_chains[lane(c, k)][c] ^= 1'b1;
    end
  endfunction

  // Lane number k (0 to 2) of a chain
  static function int unsigned lane(int unsigned chain, int unsigned k);
    int unsigned residue = chain % 8;
    int unsigned group = chain / 8;
    int unsigned pair_index = group % 21;
    int unsigned offset[3];
    int unsigned n = 0;
    offset[0] = 0;
    for (int unsigned d1 = 1; d1 <= 6; d1++) begin
      for (int unsigned d2 = d1 + 1; d2 <= 7; d2++) begin
        if (n == pair_index) begin
          offset[1] = d1;
          offset[2] = d2;
        end
        n++;
      end
    end
    return 8 * ((group + k) % GROUPS) + (residue + offset[k]) % 8;
  endfunction

  // Lanes of one unload shift; a mask bit of 1 drops its chain
  function blh_lane_bits_t compact(blh_chain_bits_t bits, blh_chain_bits_t mask);
    blh_chain_bits_t kept = bits & ~mask;
    blh_lane_bits_t  lanes;
    for (int unsigned l = 0; l < LANES; l++) lanes[l] = ^(kept & lane_chains[l]);
    return lanes;
  endfunction

  // Lanes that an unmasked unknown chain bit reaches
  function blh_lane_bits_t compact_unknown(blh_chain_bits_t unknown, blh_chain_bits_t mask);
    blh_chain_bits_t kept = unknown & ~mask;
    blh_lane_bits_t  lanes;
    for (int unsigned l = 0; l < LANES; l++) lanes[l] = |(kept & lane_chains[l]);
    return lanes;
  endfunction

  // ATE output word: bit i is the XOR of every lane l with l mod W = i
  static function blh_ate_word_t fold(blh_lane_bits_t lanes, int unsigned width);
    blh_ate_word_t word = '0;
    for (int unsigned l = 0; l < LANES; l++) word[l%width] ^= lanes[l];
    return word;
  endfunction

  // Unknown bits of a folded word
  static function blh_ate_word_t fold_unknown(blh_lane_bits_t lanes, int unsigned width);
    blh_ate_word_t word = '0;
    for (int unsigned l = 0; l < LANES; l++) word[l%width] |= lanes[l];
    return word;
  endfunction
endclass
