// Rounder with 16-bit saturation

module blh_tb_sample_round
  import blh_tb_sample_pkg::*;
(
    input  logic [ ACC_W-1:0] acc,
    input  logic              force_fit,
    output logic [DATA_W-1:0] value,
    output logic              saturated,
    output logic              guard_ones,
    output logic              guard_zeros
);

  localparam int unsigned SUM_W = ACC_W + 1;
  localparam int unsigned GUARD_W = SUM_W - PROD_W + 1;
  localparam logic [SUM_W-1:0] HALF = SUM_W'(32'h0000_8000);

  logic [  SUM_W-1:0] sum;
  logic [GUARD_W-1:0] guard;

  // Add 8000h one bit wider, so the sum never wraps
  assign sum = {acc[ACC_W-1], acc} + HALF;

  // Control point: the detector sees sign-extended guard bits
  assign guard = force_fit ? {GUARD_W{sum[PROD_W-1]}} : sum[SUM_W-1:PROD_W-1];

  assign guard_ones = &guard;
  assign guard_zeros = ~|guard;
  assign saturated = !(guard_ones || guard_zeros);

  always_comb begin
    value = sum[PROD_W-1:DATA_W];
    if (saturated) begin
      value = sum[SUM_W-1] ? {1'b1, {(DATA_W - 1) {1'b0}}} : {1'b0, {(DATA_W - 1) {1'b1}}};
    end
  end

endmodule
