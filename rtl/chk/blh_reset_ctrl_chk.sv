// Warm reset sequencer checker

module blh_reset_ctrl_chk #(
    parameter int unsigned FREEZE_LEAD  = 2,
    parameter int unsigned FREEZE_TRAIL = 4
) (
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic guard_freeze,
    input logic core_rst_n
);

  // Cycles from a steady warm reset level to the core reset
  localparam int unsigned ASSERT_BOUND = FREEZE_LEAD + 4;
  localparam int unsigned RELEASE_BOUND = FREEZE_LEAD + 4;

  default clocking @(posedge clk);
  endclocking

  logic por_active;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign por_active = !por_n;

  default disable iff (por_active);

  // Hold the core in reset behind a frozen guard under power-on reset
  por_holds_frozen :
  assert property (disable iff (1'b0) por_active |-> !core_rst_n && guard_freeze);

  // Core reset only behind a settled freeze, which rises a cycle before the
  // lead count starts
  for (genvar back = 1; back <= FREEZE_LEAD + 1; back++) begin : g_lead
    reset_behind_freeze :
    assert property ($fell(core_rst_n) |-> $past(guard_freeze, back));
  end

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
