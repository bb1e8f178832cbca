// FSM state and arc cover points

module blh_fsm_cov #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned ID    = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] state
);

  logic [WIDTH-1:0] previous_q;
  logic previous_valid_q;
  logic changed;
  logic [7:0] state_code;
  logic [7:0] arc_code;

  // Track the state of the last cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q <= '0;
      previous_valid_q <= 1'b0;
    end else begin
      previous_q <= state;
      previous_valid_q <= 1'b1;
    end
  end

  // Code every state with the FSM's own number in the top bits
  assign changed = previous_valid_q && previous_q != state;
  assign state_code = {4'(ID), 4'(state)};
  assign arc_code = {4'(previous_q), 4'(state)};

  // Sample each state entered and each change of state
  always @(posedge clk) begin
    if (rst_n && (changed || !previous_valid_q)) begin
      blh_cov_pkg::collector.fsm_cg.sample(state_code, '0, '0, 1'b0);
    end
    if (rst_n && changed) blh_cov_pkg::collector.fsm_cg.sample('0, 4'(ID), arc_code, 1'b1);
  end

endmodule
