// Credit rule for the proofs

module blh_formal_credits #(
    parameter int unsigned DEPTH = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         started,
    input  logic                         send,
    input  logic                         credit,
    output logic [$clog2(DEPTH + 1)-1:0] credits_q
);

  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);

  // Count the credits held by the sender
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(DEPTH);
    end else begin
      credits_q <= credits_q - CREDIT_W'(send) + CREDIT_W'(credit);
    end
  end

  // Send only with a credit
  always_comb begin
    if (started && rst_n && (credits_q == '0)) begin
      assume (!send);
    end
  end

endmodule
