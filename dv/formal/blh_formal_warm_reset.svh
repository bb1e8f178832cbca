// Warm reset sequence of the slice proofs

  // Sequence the warm reset as the top level does
  blh_reset_ctrl #(
      .FREEZE_LEAD (RESET_FREEZE_LEAD),
      .FREEZE_TRAIL(RESET_FREEZE_TRAIL)
  ) reset_ctrl (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .guard_freeze(guard_freeze),
      .core_rst_n  (core_rst_n),
      .core_por_n  (core_por_n)
  );
