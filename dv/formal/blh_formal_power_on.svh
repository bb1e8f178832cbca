// Power-on start of the slice proofs

  logic init_q = 1'b1;

  // Start from a power-on reset
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!por_n);
    end
  end
