// Reset controller of the central-unit proofs

  logic guard_freeze;
  logic core_rst_n;
  logic core_por_n;

  blh_reset_ctrl u_reset_ctrl (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .guard_freeze(guard_freeze),
      .core_rst_n  (core_rst_n),
      .core_por_n  (core_por_n)
  );
