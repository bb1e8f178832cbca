// Partition invariant checker

module blh_tb_invariant_chk
  import blh_tb_part_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = blh_build_pkg::NUM_CHAINS,
    parameter int unsigned NUM_DOMAINS = blh_build_pkg::NUM_DOMAINS,
    parameter int unsigned NUM_TP = 8,
    parameter string NAME = "partition"
) (
    input logic clk,
    input logic por_n,
    input logic phase_ref,
    input logic [63:0] cycle,
    input logic [NUM_DOMAINS-1:0] domain_edge,
    input logic [NUM_CHAINS-1:0] scan_in,
    input logic scan_en,
    input logic cell_scan_en,
    input logic [1:0] se_depth,
    input logic [NUM_TP-1:0] tp_en,
    input logic [NUM_DOMAINS-1:0] cg_en,
    input logic clamp,
    input logic reset_req,
    input logic reset_done,
    input logic quiesce_req,
    input logic quiesce_ack,

    // Configuration hook: the snapshot of the running configuration
    input logic cfg_active,
    input logic cfg_strict,
    input logic cfg_stop,
    input blh_tb_timing_cfg_t cfg,

    output logic selected,
    output logic dirty,
    output int unsigned select_errors,
    output int unsigned reentry_errors,
    output int unsigned timing_errors,
    output logic overhead_valid,
    output int overhead,
    output int expected_overhead
);

  localparam int unsigned MAX_PULSES = 4;

  logic selected_q;
  logic dirty_q;
  logic [2:0] progress_q;
  logic quiesce_req_q;
  logic clamp_q;
  logic mission_outputs;

  // ---------------------------------------------------------------------------
  // Unselected partitions see mission values
  // ---------------------------------------------------------------------------

  assign mission_outputs = !scan_en && (tp_en == '0) && (cg_en == '1) && !clamp && !reset_req &&
      (scan_in == '0);
  assign selected = selected_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      selected_q <= 1'b0;
    end else begin
      if (quiesce_req && quiesce_ack) selected_q <= 1'b1;
      else if (!quiesce_req) selected_q <= 1'b0;
    end
  end

  initial select_errors = 0;

  a_unselected_mission :
  assert property (@(posedge clk) disable iff (!por_n) !selected_q |-> mission_outputs)
  else begin
    select_errors++;
    if (select_errors <= 5) begin
      $display(
          "%t ERROR %s: unselected partition sees scan_en %b tp_en %h cg_en %b clamp %b reset_req %b scan_in %0s",
          $realtime, NAME, scan_en, tp_en, cg_en, clamp, reset_req,
          (scan_in == '0) ? "0" : "nonzero");
    end
  end

  a_unselected_cells :
  assert property (@(posedge clk) disable iff (!por_n) !selected_q |-> !cell_scan_en)
  else begin
    select_errors++;
    if (select_errors <= 5) begin
      $display("%t ERROR %s: unselected partition's scan cells see scan_en 1", $realtime, NAME);
    end
  end

  // ---------------------------------------------------------------------------
  // Scan enable at the scan cells
  // ---------------------------------------------------------------------------

  logic por_seen_q = 1'b0;
  logic reset_req_q;
  int unsigned cell_errors;
  int unsigned plan_errors;
  logic cells_shifted_q;
  logic [3:0] port_zero_run_q;
  logic [NUM_DOMAINS-1:0] cell_strobe;

  assign cell_strobe   = domain_edge & cg_en;
  assign timing_errors = plan_errors + cell_errors;

  // Count the cycles since the port's scan_en was last 1
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      reset_req_q <= 1'b0;
      port_zero_run_q <= '1;
      cells_shifted_q <= 1'b0;
    end else begin
      reset_req_q <= reset_req;
      if (scan_en) port_zero_run_q <= '0;
      else if (port_zero_run_q != '1) port_zero_run_q <= port_zero_run_q + 4'd1;
      if (!clamp) cells_shifted_q <= 1'b0;
      else if (cell_scan_en && (cell_strobe != '0)) cells_shifted_q <= 1'b1;
    end
  end

  initial cell_errors = 0;

  // Check every domain edge against the scan enable its cells see, and
  // reset_req against the port's scan_en. The block has no reset, because
  // por_n alone must also leave the cells at 0.
  always @(posedge clk) begin
    if (!por_n) por_seen_q <= 1'b1;
    if (por_seen_q && (cell_strobe != '0)) begin
      if (cell_scan_en && (!por_n || !clamp || reset_req)) begin
        cell_errors <= cell_errors + 1;
        if (cell_errors < 5) begin
          $display(
              "%t ERROR %s: domains %b take an edge while the scan cells see scan_en 1 (por_n %b clamp %b reset_req %b)",
              $realtime, NAME, cell_strobe, por_n, clamp, reset_req);
        end
      end
      if (por_n && scan_en && !cell_scan_en && clamp && !reset_req && !cells_shifted_q) begin
        cell_errors <= cell_errors + 1;
        if (cell_errors < 5) begin
          $display("%t ERROR %s: domains %b take an edge at scan entry before the scan cells see 1",
                   $realtime, NAME, cell_strobe);
        end
      end
    end
    if (por_n && por_seen_q && reset_req && !reset_req_q) begin
      if (scan_en || (int'(port_zero_run_q) < int'(se_depth) + 1)) begin
        cell_errors <= cell_errors + 1;
        $display(
            "%t ERROR %s: reset_req rose %0d cycles after scan_en fell at the port, depth %0d needs %0d",
            $realtime, NAME, port_zero_run_q, se_depth, int'(se_depth) + 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Re-entry only through a completed reset handshake
  // ---------------------------------------------------------------------------

  assign dirty = dirty_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      dirty_q <= 1'b0;
      progress_q <= '0;
      quiesce_req_q <= 1'b0;
      clamp_q <= 1'b0;
    end else begin
      quiesce_req_q <= quiesce_req;
      clamp_q <= clamp;
      if (scan_en || cell_scan_en || (tp_en != '0)) begin
        dirty_q <= 1'b1;
        progress_q <= '0;
      end else if (dirty_q) begin
        unique case (progress_q)
          3'd0: if (reset_req) progress_q <= 3'd1;
          3'd1: if (reset_req && reset_done) progress_q <= 3'd2;
          3'd2: if (!reset_req && reset_done) progress_q <= 3'd3;
          3'd3: if (!reset_req && !reset_done) dirty_q <= 1'b0;
          default: progress_q <= '0;
        endcase
      end
    end
  end

  initial reentry_errors = 0;

  a_release_after_reset :
  assert property (@(posedge clk) disable iff (!por_n) (quiesce_req_q && !quiesce_req) |-> !dirty_q)
  else begin
    reentry_errors++;
    $display("%t ERROR %s: quiesce_req fell holding scan state (reset handshake at step %0d)",
             $realtime, NAME, progress_q);
  end

  a_unclamp_after_reset :
  assert property (@(posedge clk) disable iff (!por_n) (clamp_q && !clamp) |-> !dirty_q)
  else begin
    reentry_errors++;
    $display("%t ERROR %s: clamp fell holding scan state (reset handshake at step %0d)", $realtime,
             NAME, progress_q);
  end

  a_scan_clamped :
  assert property (@(posedge clk) disable iff (!por_n)
                   (scan_en || cell_scan_en || (tp_en != '0)) |-> clamp)
  else begin
    reentry_errors++;
    $display("%t ERROR %s: scan_en or tp_en active without clamp", $realtime, NAME);
  end

  // ---------------------------------------------------------------------------
  // Capture timing of the snapshotted configuration, at the scan cells
  // ---------------------------------------------------------------------------

  logic [1:0] ref_phase_q;
  logic scan_en_q;
  logic [NUM_DOMAINS-1:0] strobe;
  logic shift;
  logic loaded_q;
  logic window_q;
  logic window_pulsed_q;
  logic exit_q;
  logic next_known_q;
  longint last_shift_q;
  longint fall_q;
  longint tc_q;
  longint next_shift_q;
  int unsigned shifts_q;
  int unsigned loads_q;
  int unsigned fall_shifts_q;
  int unsigned seen_q[NUM_DOMAINS];
  longint expected_q[NUM_DOMAINS][MAX_PULSES];

  assign strobe = domain_edge & cg_en;
  assign shift  = cell_scan_en && (strobe != '0);

  // Return the ratio of a domain code
  function automatic int unsigned ratio_of(input logic [1:0] code);
    return (code == 2'd0) ? 1 : ((code == 2'd1) ? 2 : 4);
  endfunction

  // Return the first cycle at or after t that ends at an edge of a 1:r domain
  function automatic longint align_edge(input longint t, input int unsigned r,
                                        input logic [1:0] ref_phase);
    longint value;
    value = t;
    while (((value - longint'(ref_phase)) % longint'(r)) != 0) value++;
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (phase_ref) ref_phase_q <= cycle[1:0];
  end

  // Keep the plan in blocking variables, because a pulse can fall in the
  // same cycle as the scan_en edge that plans its window
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      scan_en_q = 1'b0;
      loaded_q = 1'b0;
      window_q = 1'b0;
      window_pulsed_q = 1'b0;
      exit_q = 1'b0;
      next_known_q = 1'b0;
      shifts_q = 0;
      loads_q = 0;
      fall_shifts_q = 0;
      overhead_valid <= 1'b0;
      plan_errors    <= 0;
    end else begin
      overhead_valid <= 1'b0;
      if (!cfg_active || cfg_stop) begin
        loaded_q = 1'b0;
        window_q = 1'b0;
        exit_q = 1'b0;
        next_known_q = 1'b0;
        shifts_q = 0;
        loads_q = 0;
      end else if (reset_req || exit_q) begin
        if (!exit_q && window_q && !window_pulsed_q && (fall_shifts_q % int'(cfg.chain_len)) != 0)
        begin
          plan_errors <= plan_errors + 1;
          $display("%t ERROR %s: final unload of %0d shifts, chain length %0d", $realtime, NAME,
                   fall_shifts_q, cfg.chain_len);
        end
        exit_q   = 1'b1;
        window_q = 1'b0;
      end else begin
        longint now;
        int unsigned max_ratio;
        bit record_wait;
        now = longint'(cycle);
        max_ratio = 1;
        for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
          if (ratio_of(cfg.ratio[d]) > max_ratio) max_ratio = ratio_of(cfg.ratio[d]);
        end

        // Plan the capture window when scan_en falls after a load
        if (scan_en_q && !cell_scan_en) begin
          longint w;
          longint tc;
          fall_shifts_q = shifts_q;
          shifts_q = 0;
          loaded_q = 1'b1;
          window_q = 1'b1;
          window_pulsed_q = 1'b0;
          fall_q = now;
          w = last_shift_q + longint'(cfg.dead_pre) + 1;
          tc = w - 1;
          for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
            longint first;
            int unsigned r;
            r = ratio_of(cfg.ratio[d]);
            first = align_edge(w + longint'(cfg.stagger[d]), r, ref_phase_q);
            seen_q[d] = 0;
            for (int unsigned n = 0; n < MAX_PULSES; n++) begin
              expected_q[d][n] = first + longint'(n * r);
            end
            if (cfg.pulses[d] != 0) begin
              if (first + longint'((int'(cfg.pulses[d]) - 1) * int'(r)) > tc) begin
                tc = first + longint'((int'(cfg.pulses[d]) - 1) * int'(r));
              end
            end
          end
          tc_q = tc;
          next_shift_q = align_edge(tc + longint'(cfg.dead_post) + 1, max_ratio, ref_phase_q);
        end

        // Check every capture pulse against the plan
        if (!cell_scan_en && window_q && (strobe != '0)) begin
          if (!window_pulsed_q && (fall_shifts_q == 0 ||
                                   (fall_shifts_q % int'(cfg.chain_len)) != 0)) begin
            plan_errors <= plan_errors + 1;
            $display("%t ERROR %s: load of %0d shifts before a capture window, chain length %0d",
                     $realtime, NAME, fall_shifts_q, cfg.chain_len);
          end
          if (fall_q != last_shift_q + 1) begin
            plan_errors <= plan_errors + 1;
            $display("%t ERROR %s: scan_en fell in cycle %0d after the shift in cycle %0d",
                     $realtime, NAME, fall_q, last_shift_q);
          end
          window_pulsed_q = 1'b1;
          for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
            if (strobe[d]) begin
              if (seen_q[d] >= int'(cfg.pulses[d]) ||
                  now != expected_q[d][seen_q[d]%MAX_PULSES]) begin
                plan_errors <= plan_errors + 1;
                $display(
                    "%t ERROR %s: capture pulse %0d of domain %0d in cycle %0d, expected %0d of %0d",
                    $realtime, NAME, seen_q[d], d, now, expected_q[d][seen_q[d]%MAX_PULSES],
                    cfg.pulses[d]);
              end
              seen_q[d] = seen_q[d] + 1;
            end
          end
        end else if (!cell_scan_en && loaded_q && !window_q && (strobe != '0)) begin
          plan_errors <= plan_errors + 1;
          $display("%t ERROR %s: pulse in cycle %0d outside any capture window", $realtime, NAME,
                   now);
        end

        // Check the window when scan_en rises again
        if (!scan_en_q && cell_scan_en && window_q) begin
          window_q = 1'b0;
          if (!window_pulsed_q && (fall_shifts_q % int'(cfg.chain_len)) != 0) begin
            plan_errors <= plan_errors + 1;
            $display("%t ERROR %s: unload-only pass of %0d shifts, chain length %0d", $realtime,
                     NAME, fall_shifts_q, cfg.chain_len);
          end
          if (window_pulsed_q || (cfg_strict && (cfg.pulses == '0))) begin
            for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
              if (seen_q[d] != int'(cfg.pulses[d])) begin
                plan_errors <= plan_errors + 1;
                $display("%t ERROR %s: domain %0d took %0d capture pulses, expected %0d",
                         $realtime, NAME, d, seen_q[d], cfg.pulses[d]);
              end
            end
            if (now != tc_q + 1) begin
              plan_errors <= plan_errors + 1;
              $display("%t ERROR %s: scan_en rose in cycle %0d, expected %0d", $realtime, NAME,
                       now, tc_q + 1);
            end
            next_known_q = 1'b1;
          end
        end

        // Check each shift pulse against the divider and the window end
        if (shift) begin
          if (shifts_q > 0) begin
            if ((now - last_shift_q) < longint'(cfg.divider) ||
                (cfg_strict && (now - last_shift_q) != longint'(cfg.divider))) begin
              plan_errors <= plan_errors + 1;
              $display("%t ERROR %s: shift pulses %0d cycles apart, divider %0d", $realtime, NAME,
                       now - last_shift_q, cfg.divider);
            end
          end else if (next_known_q) begin
            // Let a load start late once an interval record may be waiting,
            // because the slice holds each pattern boundary until the fail
            // log has taken the record
            record_wait = (cfg.record_load != '0) && (loads_q >= int'(cfg.record_load));
            if (now < next_shift_q || (cfg_strict && !record_wait && now != next_shift_q)) begin
              plan_errors <= plan_errors + 1;
              $display("%t ERROR %s: first shift of a load in cycle %0d, expected %0d", $realtime,
                       NAME, now, next_shift_q);
            end
            overhead_valid <= window_pulsed_q;
            overhead <= int'(now - last_shift_q) - int'(cfg.divider);
            expected_overhead <= int'(next_shift_q - last_shift_q) - int'(cfg.divider);
          end
          if (shifts_q == 0) loads_q = loads_q + 1;
          shifts_q = shifts_q + 1;
          last_shift_q = now;
          next_known_q = 1'b0;
        end
      end
      scan_en_q = cell_scan_en;
    end
  end

endmodule
