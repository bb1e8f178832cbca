// Testbench clock generator

module blh_tb_clock_gen #(
    parameter int unsigned NUM_PARTITIONS = 1,
    parameter int unsigned NUM_DOMAINS = 2,
    parameter int unsigned HALF_PERIOD_PS = 833,
    parameter int unsigned REF_PHASE = 3
) (
    output logic clk,
    output logic phase_ref,
    output logic [63:0] cycle,
    input logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0][1:0] ratio,
    output logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] domain_edge,
    output logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] domain_clk
);

  timeunit 1ps; timeprecision 1ps;

  // Run the 600 MHz subsystem clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  // Count cycles from time 0
  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  // Mark the reference cycle, one in four
  assign phase_ref = (cycle[1:0] == 2'(REF_PHASE));

  // Derive each domain's edges from the reference phase
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_partition
    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      logic [1:0] phase;
      assign phase = cycle[1:0] - 2'(REF_PHASE);
      always_comb begin
        unique case (ratio[p][d])
          2'd0: domain_edge[p][d] = 1'b1;
          2'd1: domain_edge[p][d] = (phase[0] == 1'b0);
          default: domain_edge[p][d] = (phase == 2'd0);
        endcase
      end

      // Show the derived clock, rising at the end of each edge cycle
      always_comb begin
        unique case (ratio[p][d])
          2'd0: domain_clk[p][d] = clk;
          2'd1: domain_clk[p][d] = phase[0];
          default: domain_clk[p][d] = (phase == 2'd1) || (phase == 2'd2);
        endcase
      end
    end
  end

endmodule
