// Shift and capture timing

// Capture window timing at the scan cells, in clk cycles counted from t0,
// the cycle of the last shift pulse of a load. A 1:r domain has a rising edge
// at the end of every cycle t with t mod r = 0, because t0 ends at an edge of
// every domain. The port's scan_en leads the cells' by se_depth cycles, so
// its changes can fall before t0.
class blh_timing_model;
  localparam int unsigned LARGEST_SE_DEPTH = 3;

  int unsigned domains;
  int unsigned divider = 2;
  int unsigned dead_pre = 1;
  int unsigned dead_post = 1;
  int unsigned se_depth = 0;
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
    se_depth  = cfg.se_depth;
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

  // First cycle of scan_en = 0 at the scan cells and at the port
  function int cell_fall();
    return 1;
  endfunction

  function int port_fall();
    return cell_fall() - int'(se_depth);
  endfunction

  // First cycle of scan_en = 1 after the window, at the scan cells and at the port
  function int cell_rise();
    return int'(last_capture()) + 1;
  endfunction

  function int port_rise();
    return cell_rise() - int'(se_depth);
  endfunction

  // Fewest cycles from the port's scan_en fall to the reset_req rise at an
  // exit; recovery has lost the depth and waits as for the largest
  function int unsigned exit_wait(bit recovery = 0);
    return (recovery ? LARGEST_SE_DEPTH : se_depth) + 1;
  endfunction
endclass
