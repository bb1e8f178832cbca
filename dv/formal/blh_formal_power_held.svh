// Single power-on reset

  // Keep por_n high after the first cycle. A power-on reset is the only one
  // that may drop the clamp at once.
  always_comb begin
    if (!init_q) begin
      assume (por_n);
    end
  end
