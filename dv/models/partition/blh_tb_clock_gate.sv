// Testbench clock gate

module blh_tb_clock_gate #(
    parameter int unsigned NUM_DOMAINS = 2
) (
    input logic clk,
    input logic por_n,
    input logic [NUM_DOMAINS-1:0] domain_edge,
    input logic [NUM_DOMAINS-1:0] cg_en,
    input logic check_en,
    output logic [NUM_DOMAINS-1:0] edge_strobe,
    output logic [NUM_DOMAINS-1:0] gated_clk,
    output int unsigned window_errors
);

  logic [NUM_DOMAINS-1:0] cg_en_q;
  logic [NUM_DOMAINS-1:0] domain_edge_q;
  logic [NUM_DOMAINS-1:0] enable_latch;

  // Pass the edge that ends a cycle with cg_en high
  assign edge_strobe = domain_edge & cg_en;

  // Latch the strobe while clk is low, as a gate cell does
  always @(negedge clk) enable_latch <= edge_strobe;
  assign gated_clk = {NUM_DOMAINS{clk}} & enable_latch;

  // Check that cg_en changes only after a cycle that ends at an edge
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      cg_en_q <= '1;
      domain_edge_q <= '1;
      window_errors <= 0;
    end else begin
      cg_en_q <= cg_en;
      domain_edge_q <= domain_edge;
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        if (check_en && (cg_en[d] != cg_en_q[d]) && !domain_edge_q[d]) begin
          window_errors <= window_errors + 1;
          $display("%t ERROR clock gate: cg_en[%0d] changed to %0b inside a domain period",
                   $realtime, d, cg_en[d]);
        end
      end
    end
  end

endmodule
