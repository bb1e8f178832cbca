// Reset controller of the central-unit proofs

  logic guard_freeze;
  logic core_rst_n;
  logic core_por_n;
  logic reach_access_guard_freeze;

  // Sequence the warm reset as the top level does. Unlike the slice proofs'
  // instance, this one drives core_por_n for the central units.
  blh_reset_ctrl #(
      .FREEZE_LEAD (RESET_FREEZE_LEAD),
      .FREEZE_TRAIL(RESET_FREEZE_TRAIL)
  ) u_reset_ctrl (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .guard_freeze(guard_freeze),
      .core_rst_n  (core_rst_n),
      .core_por_n  (core_por_n)
  );

  // Delay the freeze to Access by the reach stages, as the top level does
  blh_pipe #(
      .STAGES     (FABRIC_STAGES),
      .data_t     (logic),
      .RESET_VALUE(1'b1)
  ) u_access_freeze_pipe (
      .clk     (clk),
      .rst_n   (core_por_n),
      .pipe_in (guard_freeze),
      .pipe_out(reach_access_guard_freeze)
  );
