// Scan state of a partition

// Contents of every chain, indexed [position][chain], with unknown bits
class blh_scan_state;
  localparam int unsigned MAX_LENGTH = blh_build_pkg::MAX_CHAIN_LEN;

  int unsigned length;
  blh_chain_bits_t value[MAX_LENGTH];
  blh_chain_bits_t unknown[MAX_LENGTH];

  // Make a state of the given chain length, every bit unknown
  function new(int unsigned length);
    this.length = length;
    foreach (value[j]) begin
      value[j]   = '0;
      unknown[j] = '1;
    end
  endfunction

  // Copy of this state
  function blh_scan_state copy();
    copy = new(length);
    copy.value = value;
    copy.unknown = unknown;
  endfunction

  // Copy whole arrays in and out. A copy inside a method runs much faster
  // than element access through a handle in the simulator.
  function void get_arrays(output blh_chain_bits_t value_out[MAX_LENGTH],
                           output blh_chain_bits_t unknown_out[MAX_LENGTH]);
    value_out   = value;
    unknown_out = unknown;
  endfunction

  function void set_arrays(input blh_chain_bits_t value_in[MAX_LENGTH],
                           input blh_chain_bits_t unknown_in[MAX_LENGTH]);
    value   = value_in;
    unknown = unknown_in;
  endfunction

  // Bit of chain c at position j, and whether it is unknown
  function bit get(int unsigned chain, int unsigned position);
    return value[position][chain];
  endfunction

  function bit is_unknown(int unsigned chain, int unsigned position);
    return unknown[position][chain];
  endfunction
endclass
