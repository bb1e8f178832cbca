// MISR

// 64-bit internal-XOR MISR, polynomial x^64 + x^4 + x^3 + x + 1, with
// tracking of the bits that an unknown input has reached
class blh_misr_model;
  localparam int unsigned LANES = blh_build_pkg::NUM_CHANNELS;
  localparam bit [63:0] POLY = 64'h1B;

  blh_signature_t state;
  blh_signature_t unknown;

  // Start from 0
  function void clear();
    state   = '0;
    unknown = '0;
  endfunction

  // Place lane l at bit l * 64 / NUM_CHANNELS
  static function bit [63:0] place(blh_lane_bits_t lanes);
    bit [63:0] vector = '0;
    for (int unsigned l = 0; l < LANES; l++) vector[l*(64/LANES)] = lanes[l];
    return vector;
  endfunction

  // Take one counted unload shift
  function void step(blh_lane_bits_t lanes, blh_lane_bits_t lanes_unknown = '0);
    state   = (state << 1) ^ (state[63] ? POLY : 64'h0) ^ place(lanes);
    unknown = (unknown << 1) | (unknown[63] ? POLY : 64'h0) | place(lanes_unknown);
  endfunction

  // Return 1 when no unknown has reached the signature
  function bit known();
    return unknown == '0;
  endfunction
endclass
