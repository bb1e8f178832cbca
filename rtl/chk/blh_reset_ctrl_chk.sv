// Warm reset sequencer checker

module blh_reset_ctrl_chk (
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic guard_freeze,
    input logic core_rst_n
);

  // Cycles from a steady warm reset level to the core reset
  localparam int unsigned ASSERT_BOUND = 6;
  localparam int unsigned RELEASE_BOUND = 6;
  localparam int unsigned FREEZE_TRAIL = 4;

  default clocking @(posedge clk);
  endclocking

  logic por_active;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign por_active = !por_n;

  default disable iff (por_active);

  // Clear both outputs under power-on reset
  por_clears_outputs :
  assert property (disable iff (1'b0) por_active |-> !core_rst_n && !guard_freeze);

  // Core reset only behind a settled freeze
  reset_behind_freeze :
  assert property ($fell(core_rst_n) |-> $past(guard_freeze, 1) && $past(guard_freeze, 2));

  // Freeze outlasts the core reset
  freeze_held_in_reset :
  assert property (!core_rst_n && guard_freeze |=> guard_freeze);

  freeze_held_after_release :
  assert property ($rose(core_rst_n) && guard_freeze |-> guard_freeze [* FREEZE_TRAIL]);

  // Warm reset reaches the core and leaves it
  warm_reset_reaches_core :
  assert property (!rst_n [* ASSERT_BOUND] |-> !core_rst_n);

  warm_release_reaches_core :
  assert property (rst_n [* RELEASE_BOUND] |-> core_rst_n);

  // Sequences worth seeing
  warm_reset_seen :
  cover property ($fell(core_rst_n));

  freeze_released :
  cover property ($fell(guard_freeze));

endmodule
