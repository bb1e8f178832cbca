// Generic scan partition

module blh_tb_generic_part
  import blh_tb_part_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = blh_build_pkg::NUM_CHAINS,
    parameter int unsigned MAX_LEN = blh_build_pkg::MAX_CHAIN_LEN,
    parameter int unsigned NUM_DOMAINS = blh_build_pkg::NUM_DOMAINS,
    parameter int unsigned NUM_TP = 8,
    parameter string NAME = "partition"
) (
    input logic clk,
    input logic por_n,
    input logic [NUM_DOMAINS-1:0] domain_edge,
    input logic [NUM_DOMAINS-1:0] edge_strobe,
    input logic domain_reset,
    input logic in_service,
    input logic scan_en,
    input logic [NUM_TP-1:0] tp_en,
    input logic [NUM_CHAINS-1:0] scan_in,
    output logic [NUM_CHAINS-1:0] scan_out,
    input logic clamp,
    input logic [MISSION_BUS_W-1:0] bus_in,
    input blh_tb_part_knobs_t knobs,
    input logic load_check,
    input logic load_keep,
    output logic [NUM_CHAINS-1:0][MAX_LEN-1:0] kept_load,
    output logic capture_edge,
    output logic [31:0] window,
    output int unsigned mission_errors,
    output int unsigned neighbour_errors,
    output int unsigned load_errors
);

  localparam int unsigned GROUP = NUM_CHAINS / NUM_DOMAINS;

  // Rings of state_q
  localparam bit FLOPS = 1'b0;
  localparam bit REFERENCE = 1'b1;

  typedef logic [MAX_LEN-1:0] chain_t;
  typedef logic [GROUP-1:0] column_t;

  // Every state is held as columns, one per flop position and domain, where
  // bit k is chain d + NUM_DOMAINS * k of domain d. Each domain's columns form
  // a ring whose head is position 0, so that a shift moves the head and a
  // clock step costs a few column writes instead of a pass over every chain.
  // Positions at and above a ring's clean mark are known to be 0. The flops
  // and the mission reference share one array, so that one task steps either.
  column_t state_q[2][NUM_DOMAINS*MAX_LEN];
  column_t load_q[NUM_DOMAINS*MAX_LEN];
  int unsigned head_q[2][NUM_DOMAINS] = '{default: 0};
  int unsigned load_head_q = 0;
  int unsigned clean_q[2][NUM_DOMAINS] = '{default: MAX_LEN};
  int unsigned load_clean_q = MAX_LEN;

  // Domains whose flops equal the mission reference below same_len_q
  logic [NUM_DOMAINS-1:0] same_q = '0;
  int unsigned same_len_q = 0;

  column_t scan_column[NUM_DOMAINS];
  column_t out_column[NUM_DOMAINS];
  column_t bus_column[NUM_DOMAINS];
  column_t tp_column[NUM_DOMAINS];
  int unsigned len;
  chain_t len_mask;
  logic scan_seen_q;
  logic window_counted_q;
  logic [31:0] window_count_q;

  if (NUM_CHAINS % NUM_DOMAINS != 0) begin : g_bad_group
    initial
      $fatal(1, "%s: %0d chains do not split into %0d domains", NAME, NUM_CHAINS, NUM_DOMAINS);
  end

  assign len = (knobs.chain_len == 0) ? 1 : int'(knobs.chain_len);
  assign len_mask = (len >= MAX_LEN) ? '1 : (chain_t'(1) << len) - 1;

  // Map the chains onto the columns
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    assign out_column[d] = state_q[FLOPS][d*MAX_LEN+head_q[FLOPS][d]];
    for (genvar k = 0; k < GROUP; k++) begin : g_chain
      assign scan_column[d][k] = scan_in[d+NUM_DOMAINS*k];
      assign scan_out[d+NUM_DOMAINS*k] = out_column[d][k];
      assign bus_column[d][k] = bus_in[(d+NUM_DOMAINS*k)%MISSION_BUS_W];
      assign tp_column[d][k] = tp_en[(d+NUM_DOMAINS*k)%8];
    end
  end

  // Return the index of a position in a domain's ring
  function automatic int unsigned at(input int unsigned domain, input int unsigned head,
                                     input int unsigned position);
    return domain * MAX_LEN + (head + position) % MAX_LEN;
  endfunction

  // Return one chain of a state, bit p from position p
  function automatic chain_t chain_of(input column_t state[NUM_DOMAINS*MAX_LEN],
                                      input int unsigned head, input int unsigned chain);
    chain_t value;
    for (int unsigned p = 0; p < MAX_LEN; p++) begin
      value[p] = state[at(chain%NUM_DOMAINS, head, p)][chain/NUM_DOMAINS];
    end
    return value;
  endfunction

  // Return the chains of a domain whose flops differ from the mission reference
  function automatic column_t mission_differs(input int unsigned domain);
    column_t differs;
    differs = '0;
    for (int unsigned p = 0; p < len; p++) begin
      differs |= state_q[FLOPS][at(domain, head_q[FLOPS][domain], p)] ^
          state_q[REFERENCE][at(domain, head_q[REFERENCE][domain], p)];
    end
    return differs;
  endfunction

  // Fold the chain ends of the flops or of the mission reference onto the bus
  function automatic logic [MISSION_BUS_W-1:0] fold(input bit ring);
    logic [MISSION_BUS_W-1:0] bus;
    column_t ends[NUM_DOMAINS];
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      ends[d] = state_q[ring][at(d, head_q[ring][d], 0)] ^
          state_q[ring][at(d, head_q[ring][d], len-1)];
    end
    bus = '0;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      bus[c%MISSION_BUS_W] ^= ends[c%NUM_DOMAINS][c/NUM_DOMAINS];
    end
    return bus;
  endfunction

  // Clear a domain of a ring for a reset
  task automatic clear_ring(input bit ring, input int unsigned domain);
    for (int unsigned p = 0; p < clean_q[ring][domain]; p++) begin
      state_q[ring][at(domain, head_q[ring][domain], p)] <= '0;
    end
    clean_q[ring][domain] <= 0;
  endtask

  // Step a domain of a ring in mission mode. Shift up, feed back
  // ~chain[len-1] ^ chain[len/2] ^ chain[0] ^ bus bit, and clear past len.
  task automatic mission_step(input bit ring, input int unsigned domain);
    int unsigned head;
    int unsigned clean;
    int unsigned next_head;
    column_t feedback;
    head = head_q[ring][domain];
    clean = clean_q[ring][domain];
    next_head = (head + MAX_LEN - 1) % MAX_LEN;
    feedback = ~state_q[ring][at(domain, head, len-1)] ^ state_q[ring][at(domain, head, len/2)] ^
        state_q[ring][at(domain, head, 0)] ^ bus_column[domain];
    state_q[ring][at(domain, next_head, 0)] <= feedback;
    for (int unsigned p = len; p <= clean && p < MAX_LEN; p++) begin
      state_q[ring][at(domain, next_head, p)] <= '0;
    end
    head_q[ring][domain]  <= next_head;
    clean_q[ring][domain] <= (clean + 1 < len) ? clean + 1 : len;
  endtask

  // Number capture windows from the first one after leaving service
  assign capture_edge = |edge_strobe && !scan_en && clamp && scan_seen_q && !domain_reset;
  assign window = window_counted_q ? window_count_q - 32'd1 : window_count_q;

  always_ff @(posedge clk) begin
    if (in_service || domain_reset) begin
      scan_seen_q <= 1'b0;
      window_counted_q <= 1'b0;
      window_count_q <= '0;
    end else if (scan_en) begin
      scan_seen_q <= 1'b1;
      window_counted_q <= 1'b0;
    end else if (capture_edge && !window_counted_q) begin
      window_counted_q <= 1'b1;
      window_count_q   <= window_count_q + 32'd1;
    end
  end

  // Update the flops of every domain that takes an edge, and step the mission
  // reference on every domain edge while unclamped. Positions at or above len
  // read as 0, because every clock masks the chains to their length.
  always_ff @(posedge clk) begin
    column_t captured[NUM_DOMAINS][MAX_LEN];
    logic [NUM_DOMAINS-1:0] capturing;

    // Capture from the old state of the chain and its neighbour
    capturing = edge_strobe & {NUM_DOMAINS{!scan_en && clamp}};
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (capturing[d]) begin
        for (int unsigned p = 0; p < len; p++) begin
          column_t value;
          value = state_q[FLOPS][at(d, head_q[FLOPS][d], p)];
          captured[d][p] = value ^ state_q[FLOPS][at(d, head_q[FLOPS][d], (p+1)%len)] ^
              ((value >> 1) | (column_t'(value[0]) << (GROUP - 1))) ^ tp_column[d];
        end
      end
    end

    // Draw the X values in chain order, so that $urandom returns the same
    // sequence as a chain-by-chain model, then flip the defects
    if (capturing != '0) begin
      for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
        if (capturing[c%NUM_DOMAINS] && knobs.x_chains[c] && scan_seen_q) begin
          captured[c%NUM_DOMAINS][0][c/NUM_DOMAINS] = 1'($urandom);
        end
      end
      for (int unsigned slot = 0; slot < DEFECT_SLOTS; slot++) begin
        int unsigned chain;
        int unsigned position;
        chain = int'(knobs.defect[slot].chain);
        position = int'(knobs.defect[slot].position);
        if (knobs.defect[slot].enable && (chain < NUM_CHAINS) && capturing[chain%NUM_DOMAINS] &&
            (knobs.defect[slot].window == window) && scan_seen_q && (position < len)) begin
          captured[chain%NUM_DOMAINS][position][chain/NUM_DOMAINS] =
              ~captured[chain%NUM_DOMAINS][position][chain/NUM_DOMAINS];
        end
      end
    end

    // Write the changed positions and clear those past len
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      int unsigned head;
      int unsigned clean;
      head  = head_q[FLOPS][d];
      clean = clean_q[FLOPS][d];
      if (domain_reset) begin
        clear_ring(FLOPS, d);
      end else if (!edge_strobe[d]) begin
        for (int unsigned p = len; p < clean; p++) state_q[FLOPS][at(d, head, p)] <= '0;
        if (clean > len) clean_q[FLOPS][d] <= len;
      end else if (scan_en) begin
        int unsigned next_head;
        next_head = (head + 1) % MAX_LEN;
        for (int unsigned p = len; p + 2 <= clean; p++) state_q[FLOPS][at(d, next_head, p)] <= '0;
        if (len < MAX_LEN) state_q[FLOPS][at(d, next_head, MAX_LEN-1)] <= '0;
        state_q[FLOPS][at(d, next_head, len-1)] <= scan_column[d];
        head_q[FLOPS][d] <= next_head;
        clean_q[FLOPS][d] <= len;
      end else if (clamp) begin
        for (int unsigned p = 0; p < len; p++) state_q[FLOPS][at(d, head, p)] <= captured[d][p];
        for (int unsigned p = len; p < clean; p++) state_q[FLOPS][at(d, head, p)] <= '0;
        clean_q[FLOPS][d] <= len;
      end else begin
        mission_step(FLOPS, d);
      end
    end

    // Step the mission reference
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (domain_reset) clear_ring(REFERENCE, d);
      else if (domain_edge[d] && !clamp) mission_step(REFERENCE, d);
    end
  end

  // Check the mission state while in service, and what the neighbours see
  // with the outputs clamped toward them. Each domain is compared with the
  // mission reference at most once a cycle, and only while it is not known to
  // equal it.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      same_q <= '1;
      same_len_q <= len;
      neighbour_errors <= 0;
      mission_errors <= 0;
    end else begin
      int unsigned wrong;

      // Track the domains that still equal the reference. Both step alike
      // when both hold or both take a mission edge, and a reset clears both.
      wrong = 0;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        logic flop_mission;
        logic flop_hold;
        logic shadow_mission;
        logic equal;
        flop_mission = edge_strobe[d] && !scan_en && !clamp;
        flop_hold = !edge_strobe[d];
        shadow_mission = domain_edge[d] && !clamp;
        equal = same_q[d] && (same_len_q == len);
        if (!equal && in_service) begin
          column_t differs;
          differs = mission_differs(d);
          equal   = (differs == '0);
          wrong += $countones(differs);
        end
        same_q[d] <= domain_reset ||
            (equal && ((flop_hold && !shadow_mission) || (flop_mission && shadow_mission)));
      end
      same_len_q <= len;

      // Check the neighbours
      if (in_service && clamp) begin
        neighbour_errors <= neighbour_errors + 1;
        $display("%t ERROR neighbour check: clamp high while in service", $realtime);
      end else if (in_service && ((same_q != '1) || (same_len_q != len))) begin
        logic [MISSION_BUS_W-1:0] bus;
        logic [MISSION_BUS_W-1:0] expected_bus;
        bus = fold(FLOPS);
        expected_bus = fold(REFERENCE);
        if (bus != expected_bus) begin
          if (neighbour_errors < 5) begin
            $display("%t ERROR neighbour check: bus %h, mission traffic %h", $realtime, bus,
                     expected_bus);
          end
          neighbour_errors <= neighbour_errors + 1;
        end
      end

      // Check the mission state
      if (wrong != 0) begin
        if (mission_errors < 5) begin
          $display("%t ERROR mission check: %0d chains differ from the mission sequence",
                   $realtime, wrong);
        end
        mission_errors <= mission_errors + 1;
      end
    end
  end

  // Follow the loads at the ports
  always_ff @(posedge clk) begin
    if (por_n && scan_en && (edge_strobe != '0)) begin
      int unsigned next_head;
      next_head = (load_head_q + 1) % MAX_LEN;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        for (int unsigned p = len; p + 2 <= load_clean_q; p++) load_q[at(d, next_head, p)] <= '0;
        if (len < MAX_LEN) load_q[at(d, next_head, MAX_LEN-1)] <= '0;
        load_q[at(d, next_head, len-1)] <= scan_column[d];
      end
      load_head_q  <= next_head;
      load_clean_q <= len;
    end
  end

  // Keep the loaded chains for the capture dump. The whole array is built in
  // a local and written once, because the simulator mishandles element writes
  // to arrays this wide.
  always_ff @(posedge clk) begin
    if (load_keep) begin
      logic [NUM_CHAINS-1:0][MAX_LEN-1:0] chains;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        for (int unsigned p = 0; p < MAX_LEN; p++) begin
          column_t column;
          column = (p < load_clean_q) ? load_q[at(d, load_head_q, p)] : '0;
          for (int unsigned k = 0; k < GROUP; k++) chains[d+NUM_DOMAINS*k][p] = column[k];
        end
      end
      kept_load <= chains;
    end
  end

  // Check the loaded flops against the shifted bits
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      load_errors <= 0;
    end else if (load_check) begin
      column_t differs[NUM_DOMAINS];
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        differs[d] = '0;
        for (int unsigned p = 0; p < len; p++) begin
          differs[d] |= state_q[FLOPS][at(d, head_q[FLOPS][d], p)] ^ load_q[at(d, load_head_q, p)];
        end
      end
      for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
        if (differs[c%NUM_DOMAINS][c/NUM_DOMAINS]) begin
          chain_t held;
          chain_t shifted;
          held = chain_of(state_q[FLOPS], head_q[FLOPS][c%NUM_DOMAINS], c) & len_mask;
          shifted = chain_of(load_q, load_head_q, c);
          load_errors <= load_errors + 1;
          $display("%t ERROR %s: chain %0d holds %h after its load, ports shifted %h", $realtime,
                   NAME, c, held, shifted);
        end
      end
    end
  end

endmodule
