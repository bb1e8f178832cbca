// Shared rules of the abort proofs

  localparam int unsigned ENGINE_STOP = 8;
  localparam int unsigned TIMEOUT_LIMIT = 5;

  logic [TIMEOUT_W-1:0] quiesce_timeout;
  logic [TIMEOUT_W-1:0] reset_timeout;
  logic [COUNT_W-1:0] stop_count_q;

  // Hold the timeouts small and steady. Registers left without a reset
  // value start anywhere, so each one is a free constant.
  always_ff @(posedge clk) begin
    quiesce_timeout <= quiesce_timeout;
    reset_timeout   <= reset_timeout;
  end

  always_comb begin
    assume (quiesce_timeout <= TIMEOUT_W'(TIMEOUT_LIMIT));
    assume (reset_timeout <= TIMEOUT_W'(TIMEOUT_LIMIT));
    assume (glb_cfg.quiesce_timeout == quiesce_timeout);
    assume (glb_cfg.reset_timeout == reset_timeout);
  end

  `include "blh_formal_power_held.svh"
  `include "blh_formal_reset_handshake.svh"

  // Count the cycles since the abort reached the engine. The abort_slice
  // proof asserts the engine idle after ENGINE_STOP of them, and abort_bound
  // assumes it.
  always_ff @(posedge clk) begin
    if (init_q || !slice_rst_n || !seq_scan_abort) begin
      stop_count_q <= '0;
    end else if (stop_count_q != '1) begin
      stop_count_q <= stop_count_q + 1'b1;
    end
  end
