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

bind blh_pat_seq blh_pat_drain_chk pat_drain_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drain_ready ((settle_q == SETTLE_W'(SETTLE_CYCLES)) && (results_q == results_expected)
                  && !record_head_valid && (record_reserved_q == '0) && record_credit_q),
    .result_valid(misr_seq_result_valid)
);
