// Shift and capture timing

// Capture window timing, in clk cycles counted from t0, the cycle of the last
// shift pulse of a load. A 1:r domain has a rising edge at the end of every
// cycle t with t mod r = 0, because t0 ends at an edge of every domain.
class blh_timing_model;
  int unsigned domains;
  int unsigned divider = 2;
  int unsigned dead_pre = 1;
  int unsigned dead_post = 1;
  int unsigned pulses[];
  int unsigned stagger[];
  int unsigned ratio[];

  // Make a timing with the register reset values for a number of domains
  function new(int unsigned domains = blh_build_pkg::NUM_DOMAINS);
    this.domains = domains;
    pulses = new[domains];
    stagger = new[domains];
    ratio = new[domains];
    for (int unsigned d = 0; d < domains; d++) begin
      pulses[d]  = 1;
      stagger[d] = d;
      ratio[d]   = 1;
    end
  endfunction

  // Take the timing fields of a run configuration
  function void from_config(blh_run_config cfg);
    divider   = cfg.divider;
    dead_pre  = cfg.dead_pre;
    dead_post = cfg.dead_post;
    for (int unsigned d = 0; d < domains; d++) begin
      pulses[d]  = cfg.pulses[d];
      stagger[d] = cfg.stagger[d];
      // Take the illegal ratio code 3 as 1:1, because the run never starts
      ratio[d]   = cfg.ratio(d) == 0 ? 1 : cfg.ratio(d);
    end
  endfunction

  // First cycle at or after t that ends at an edge of a 1:r domain
  static function int unsigned align_up(int unsigned t, int unsigned r);
    return ((t + r - 1) / r) * r;
  endfunction

  // Cycle w in which the window starts
  function int unsigned window_start();
    return dead_pre + 1;
  endfunction

  // Cycles of the capture pulses of one domain, in order
  function void pulse_cycles(int unsigned domain, ref int unsigned cycles[$]);
    int unsigned first = align_up(window_start() + stagger[domain], ratio[domain]);
    cycles.delete();
    for (int unsigned n = 0; n < pulses[domain]; n++) cycles.push_back(first + n * ratio[domain]);
  endfunction

  // Cycle tc of the last capture pulse of any domain, w - 1 without pulses
  function int unsigned last_capture();
    int unsigned tc = window_start() - 1;
    for (int unsigned d = 0; d < domains; d++) begin
      int unsigned cycles[$];
      pulse_cycles(d, cycles);
      if (cycles.size() > 0 && cycles[$] > tc) tc = cycles[$];
    end
    return tc;
  endfunction

  // Largest ratio among the domains
  function int unsigned max_ratio();
    max_ratio = 1;
    for (int unsigned d = 0; d < domains; d++) if (ratio[d] > max_ratio) max_ratio = ratio[d];
  endfunction

  // Cycle of the first shift pulse of the next load
  function int unsigned next_shift();
    return align_up(last_capture() + dead_post + 1, max_ratio());
  endfunction

  // Per-pattern overhead beyond the shift cycles
  function int overhead();
    return int'(next_shift()) - int'(divider);
  endfunction
endclass
