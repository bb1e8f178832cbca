// Generic scan partition

// C chains of length L, chain c in domain c mod D. Each capture pulse of
// domain d sets every flop (c, j) of its chains to
// old(c, j) ^ old(c, (j+1) mod L) ^ old((c+D) mod C, j) ^ tp_en[c mod 8].
// X sources make position 0 of a chain unknown at every pulse. The defect
// inverts what flop (defect_chain, defect_position) captures at every pulse
// of its domain in one capture window, counted from 0 at the run's first
// window in the normal pass and separately from 0 at the first rerun window.
class blh_generic_part_model extends blh_part_capture_model;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;

  blh_chain_bits_t x_chains;
  bit defect_enable;
  int unsigned defect_chain;
  int unsigned defect_position;
  // Normal-pass window of the defect, -1 for none
  int defect_window = -1;
  // Rerun window of the defect, -1 for none
  int defect_rerun_window = -1;

  protected blh_chain_bits_t domain_chains[DOMAINS];

  function new();
    x_chains = '0;
    foreach (domain_chains[d]) domain_chains[d] = '0;
    for (int unsigned c = 0; c < CHAINS; c++) domain_chains[c%DOMAINS][c] = 1'b1;
  endfunction

  // Make position 0 of a chain an X source
  function void add_x_source(int unsigned chain);
    x_chains[chain] = 1'b1;
  endfunction

  // Set the defect; a window of -1 disables it in that pass
  function void set_defect(int unsigned chain, int unsigned position, int window,
                           int rerun_window = -1);
    defect_enable = 1;
    defect_chain = chain;
    defect_position = position;
    defect_window = window;
    defect_rerun_window = rerun_window;
  endfunction

  // Return 1 if the defect acts in this window
  function bit defect_active(blh_capture_ctx_t ctx);
    if (!defect_enable) return 0;
    if (ctx.rerun) return defect_rerun_window >= 0 && ctx.window == defect_rerun_window;
    return defect_window >= 0 && ctx.window == defect_window;
  endfunction

  virtual function void capture(blh_scan_state state, bit [7:0] tp_en, int unsigned pulses[DOMAINS],
                                blh_capture_ctx_t ctx);
    int unsigned length = state.length;
    blh_chain_bits_t test_points = {(CHAINS / 8) {tp_en}};
    bit invert = defect_active(ctx);
    bit any_unknown = x_chains != 0;
    blh_chain_bits_t value[blh_scan_state::MAX_LENGTH];
    blh_chain_bits_t unknown[blh_scan_state::MAX_LENGTH];

    // Work on local copies
    state.get_arrays(value, unknown);
    for (int unsigned j = 0; j < length; j++) if (unknown[j] != 0) any_unknown = 1;

    for (int unsigned d = 0; d < DOMAINS; d++) begin
      blh_chain_bits_t mask = domain_chains[d];
      for (int unsigned n = 0; n < pulses[d]; n++) begin
        // Keep position 0, the only old value overwritten before its last use
        blh_chain_bits_t first_value = value[0];
        blh_chain_bits_t first_unknown = unknown[0];

        // Update every position of the domain's chains
        for (int unsigned j = 0; j < length; j++) begin
          blh_chain_bits_t current = value[j];
          blh_chain_bits_t next = j + 1 < length ? value[j+1] : first_value;
          blh_chain_bits_t across = (current >> DOMAINS) | (current << (CHAINS - DOMAINS));
          value[j] = current ^ ((next ^ across ^ test_points) & mask);
          if (any_unknown) begin
            blh_chain_bits_t current_unknown = unknown[j];
            blh_chain_bits_t next_unknown = j + 1 < length ? unknown[j+1] : first_unknown;
            blh_chain_bits_t across_unknown = (current_unknown >> DOMAINS) |
                (current_unknown << (CHAINS - DOMAINS));
            unknown[j] = current_unknown | ((next_unknown | across_unknown) & mask);
          end
        end

        // Apply X sources and the defect
        unknown[0] |= x_chains & mask;
        if (invert && mask[defect_chain] && defect_position < length) begin
          value[defect_position][defect_chain] ^= 1'b1;
        end
      end
    end
    state.set_arrays(value, unknown);
  endfunction
endclass
