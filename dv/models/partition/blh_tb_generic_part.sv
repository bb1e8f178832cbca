// Generic scan partition

module blh_tb_generic_part
  import blh_tb_part_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = blh_build_pkg::NUM_CHAINS,
    parameter int unsigned MAX_LEN = blh_build_pkg::MAX_CHAIN_LEN,
    parameter int unsigned NUM_DOMAINS = blh_build_pkg::NUM_DOMAINS,
    parameter int unsigned NUM_TP = 8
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
    output logic [MISSION_BUS_W-1:0] bus_out,
    input blh_tb_part_knobs_t knobs,
    output logic [NUM_CHAINS-1:0][MAX_LEN-1:0] flops,
    output logic capture_edge,
    output logic [31:0] window,
    output int unsigned mission_errors,
    output int unsigned neighbour_errors
);

  typedef logic [MAX_LEN-1:0] chain_t;

  logic [NUM_CHAINS-1:0][MAX_LEN-1:0] shadow;
  int unsigned len;
  chain_t len_mask;
  logic scan_seen_q;
  logic window_counted_q;
  logic [31:0] window_count_q;
  logic [MISSION_BUS_W-1:0] expected_bus;

  assign len = (knobs.chain_len == 0) ? 1 : int'(knobs.chain_len);
  assign len_mask = (len >= MAX_LEN) ? '1 : (chain_t'(1) << len) - 1;

  // Drive position 0 of every chain
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_scan_out
    assign scan_out[c] = flops[c][0];
  end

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

  // Update the flops of every domain that takes an edge. Build the whole next
  // state from a copy, because a capture reads other chains' old values.
  always_ff @(posedge clk) begin
    logic [NUM_CHAINS-1:0][MAX_LEN-1:0] old_flops;
    logic [NUM_CHAINS-1:0][MAX_LEN-1:0] next_flops;
    old_flops  = flops;
    next_flops = old_flops;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      int unsigned domain;
      chain_t old_value;
      chain_t next_value;
      domain = c % NUM_DOMAINS;
      old_value = old_flops[c] & len_mask;
      next_value = old_value;
      if (edge_strobe[domain]) begin
        if (scan_en) begin
          next_value = (old_value >> 1) | (chain_t'(scan_in[c]) << (len - 1));
        end else if (clamp) begin
          next_value = old_value ^ ((old_value >> 1) | (chain_t'(old_value[0]) << (len - 1)));
          next_value ^= old_flops[(c+NUM_DOMAINS)%NUM_CHAINS] & len_mask;
          if (tp_en[c%8]) next_value = ~next_value;
          next_value &= len_mask;
          if (knobs.x_chains[c] && scan_seen_q) next_value[0] = 1'($urandom);
          for (int unsigned slot = 0; slot < DEFECT_SLOTS; slot++) begin
            if (knobs.defect[slot].enable && (int'(knobs.defect[slot].chain) == c) &&
                (knobs.defect[slot].window == window) && scan_seen_q &&
                (int'(knobs.defect[slot].position) < len)) begin
              next_value[knobs.defect[slot].position] = ~next_value[knobs.defect[slot].position];
            end
          end
        end else begin
          next_value = mission_step(old_value, len, bus_in[c%MISSION_BUS_W]);
        end
      end
      if (domain_reset) next_value = '0;
      next_flops[c] = next_value;
    end
    flops <= next_flops;
  end

  // Step the mission reference on every domain edge while unclamped
  always_ff @(posedge clk) begin
    logic [NUM_CHAINS-1:0][MAX_LEN-1:0] next_shadow;
    next_shadow = shadow;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      if (domain_reset) begin
        next_shadow[c] = '0;
      end else if (domain_edge[c%NUM_DOMAINS] && !clamp) begin
        next_shadow[c] = mission_step(shadow[c], len, bus_in[c%MISSION_BUS_W]);
      end
    end
    shadow <= next_shadow;
  end

  // Check the mission state while in service
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      mission_errors <= 0;
    end else if (in_service) begin
      int unsigned wrong;
      wrong = 0;
      for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
        if (((flops[c] ^ shadow[c]) & len_mask) != '0) wrong++;
      end
      if (wrong != 0) begin
        if (mission_errors < 5) begin
          $display("%t ERROR mission check: %0d chains differ from the mission sequence",
                   $realtime, wrong);
        end
        mission_errors <= mission_errors + 1;
      end
    end
  end

  // Clamp the outputs toward the neighbours
  assign bus_out = clamp ? '0 : mission_fold(flops, len);
  assign expected_bus = mission_fold(shadow, len);

  // Check what the neighbours see
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      neighbour_errors <= 0;
    end else if (clamp && (bus_out != '0)) begin
      neighbour_errors <= neighbour_errors + 1;
      $display("%t ERROR neighbour check: clamped bus is not 0", $realtime);
    end else if (in_service && clamp) begin
      neighbour_errors <= neighbour_errors + 1;
      $display("%t ERROR neighbour check: clamp high while in service", $realtime);
    end else if (in_service && (bus_out != expected_bus)) begin
      if (neighbour_errors < 5) begin
        $display("%t ERROR neighbour check: bus %h, mission traffic %h", $realtime, bus_out,
                 expected_bus);
      end
      neighbour_errors <= neighbour_errors + 1;
    end
  end

endmodule
