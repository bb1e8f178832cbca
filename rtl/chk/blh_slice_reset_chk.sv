// Slice reset checker

module blh_slice_reset_chk
  import blh_pkg::*;
(
    input logic clk,
    input logic slice_por_n,
    input logic slice_rst_n,
    input logic guard_freeze_q
);

  logic por_active;
  logic warm_active;

  // Sample the resets through nets of their own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous resets.
  assign por_active  = !slice_por_n;
  assign warm_active = !slice_rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (por_active);

  // Guard frozen whenever a slice flop is in warm reset
  frozen_in_warm_reset :
  assert property (warm_active |-> guard_freeze_q);

  // Freeze leads the reset at the slice flops
  for (genvar back = 1; back <= SLICE_FREEZE_LEAD; back++) begin : g_lead
    freeze_leads_reset :
    assert property ($rose(warm_active) |-> $past(guard_freeze_q, back));
  end

  // Freeze outlasts the release at the slice flops
  freeze_trails_release :
  assert property ($fell(warm_active) |-> guard_freeze_q [* SLICE_FREEZE_TRAIL]);

  // Sequences worth seeing
  warm_reset_at_slice :
  cover property ($rose(warm_active));

endmodule
