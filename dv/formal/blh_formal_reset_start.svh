// Reset start of the unit proofs

  logic started_q = 1'b0;

  // Start from reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end
