// Warm reset sequencer checker

module blh_reset_ctrl_chk #(
    parameter int unsigned FREEZE_LEAD  = 2,
    parameter int unsigned FREEZE_TRAIL = 4
) (
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic guard_freeze,
    input logic core_rst_n,
    input logic core_por_n,
    input logic sequence_held
);

  // Cycles from a steady warm reset level to the core reset
  localparam int unsigned ASSERT_BOUND = FREEZE_LEAD + 4;
  localparam int unsigned RELEASE_BOUND = FREEZE_LEAD + 4;

  // Edges at which por_n is high before the central power-on reset releases
  localparam int unsigned POR_RELEASE_EDGES = 2;

  default clocking @(posedge clk);
  endclocking

  logic por_active;
  logic [1:0] por_edges_q;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign por_active = !por_n;

  default disable iff (por_active);

  // Hold the core in reset behind a frozen guard under power-on reset
  por_holds_frozen :
  assert property (disable iff (1'b0) por_active |-> !core_rst_n && guard_freeze);

  // Count the edges since por_n rose
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      por_edges_q <= '0;
    end else if (por_edges_q != 2'(POR_RELEASE_EDGES)) begin
      por_edges_q <= por_edges_q + 1'b1;
    end
  end

  // Central power-on reset asserts with por_n and releases on the second edge
  core_por_follows_por :
  assert property (disable iff (1'b0)
      core_por_n == (!por_active && por_edges_q == 2'(POR_RELEASE_EDGES)));

  // Flops on the power-on reset alone leave it while the core reset and the
  // freeze still hold their inputs
  core_por_releases_in_core_reset :
  assert property ($rose(core_por_n) |-> !core_rst_n && guard_freeze);

  // The sequencer's own flops leave por_n unsynchronized, so their next
  // state must equal their reset state at the first edge after it rises
  sequence_held_over_por_release :
  assert property (por_edges_q == '0 |-> sequence_held);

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
