// Accumulator to 32-bit saturation

module blh_tb_sample_sat32
  import blh_tb_sample_pkg::*;
(
    input  logic [ ACC_W-1:0] acc,
    input  logic              force_fit,
    output logic [PROD_W-1:0] value,
    output logic              saturated,
    output logic              guard_ones,
    output logic              guard_zeros
);

  localparam int unsigned GUARD_W = ACC_W - PROD_W + 1;

  logic [GUARD_W-1:0] guard;

  // Control point: the detector sees sign-extended guard bits
  assign guard = force_fit ? {GUARD_W{acc[PROD_W-1]}} : acc[ACC_W-1:PROD_W-1];

  assign guard_ones = &guard;
  assign guard_zeros = ~|guard;
  assign saturated = !(guard_ones || guard_zeros);

  always_comb begin
    value = acc[PROD_W-1:0];
    if (saturated) begin
      value = acc[ACC_W-1] ? {1'b1, {(PROD_W - 1) {1'b0}}} : {1'b0, {(PROD_W - 1) {1'b1}}};
    end
  end

endmodule
