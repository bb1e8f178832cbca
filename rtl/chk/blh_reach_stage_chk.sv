// Reach stage checker

module blh_reach_stage_chk
  import blh_build_pkg::*;
(
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic reset_reach_guard_freeze,
    input logic reach_slice_guard_freeze,
    input logic up_guarded,
    input logic up_recovering
);

  localparam int unsigned SETTLE_W = $clog2(FABRIC_STAGES + 1);

  logic por_active;
  logic warm_active;
  logic [SETTLE_W-1:0] settle_q;
  logic settled;

  // Sample the resets through nets of their own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous resets.
  assign por_active  = !por_n;
  assign warm_active = !rst_n;

  // Count the cycles since power-on reset, up to the stage count
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == SETTLE_W'(FABRIC_STAGES));

  default clocking @(posedge clk);
  endclocking

  default disable iff (por_active);

  // Freeze arrives exactly FABRIC_STAGES cycles late, and frozen before that
  freeze_delayed :
  assert property (settled |-> reach_slice_guard_freeze == $past(
      reset_reach_guard_freeze, FABRIC_STAGES
  ));

  frozen_after_power_on :
  assert property (!settled |-> reach_slice_guard_freeze);

  // Freeze held through every warm reset of the data stages
  frozen_in_warm_reset :
  assert property (warm_active |-> reach_slice_guard_freeze);

  // Up stages come out of reset showing the slice as not free
  up_not_free_after_reset :
  assert property ($rose(rst_n) |-> up_guarded && up_recovering);

  // Sequences worth seeing
  freeze_passed :
  cover property ($fell(reach_slice_guard_freeze));

endmodule

bind blh_reach_stage blh_reach_stage_chk reach_stage_chk (
    .clk                     (clk),
    .por_n                   (por_n),
    .rst_n                   (rst_n),
    .reset_reach_guard_freeze(reset_reach_guard_freeze),
    .reach_slice_guard_freeze(reach_slice_guard_freeze),
    .up_guarded              (reach_fabric_up.status.guarded),
    .up_recovering           (reach_fabric_up.status.recovering)
);
