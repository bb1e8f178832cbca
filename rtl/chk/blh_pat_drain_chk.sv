// Pattern sequencer drain checker

module blh_pat_drain_chk (
    input logic clk,
    input logic rst_n,
    input logic drain_ready,
    input logic result_valid
);

  logic reset_active;

  assign reset_active = !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // Once settle, result count, records and credit all allow the drain, no
  // MISR result is left in flight. The pat_drain proof shows the same.
  drain_after_last_result :
  assert property (drain_ready |-> !result_valid);

endmodule
