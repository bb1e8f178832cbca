// Radix-4 Booth multiplier

module blh_tb_sample_booth
  import blh_tb_sample_pkg::*;
(
    input  logic [DATA_W-1:0] multiplicand,
    input  logic [DATA_W-1:0] multiplier,
    output logic [PROD_W-1:0] product
);

  localparam int unsigned NUM_DIGITS = DATA_W / 2;
  localparam int unsigned MAG_W = DATA_W + 1;

  logic [DATA_W:0] multiplier_ext;
  logic [MAG_W-1:0] multiplicand_ext;
  logic [NUM_DIGITS-1:0][PROD_W-1:0] partial;
  logic [NUM_DIGITS-1:0][PROD_W-1:0] correction;

  assign multiplier_ext   = {multiplier, 1'b0};
  assign multiplicand_ext = {multiplicand[DATA_W-1], multiplicand};

  for (genvar digit = 0; digit < NUM_DIGITS; digit++) begin : g_digit
    logic [2:0] window;
    logic select_one;
    logic select_two;
    logic negate;
    logic [MAG_W-1:0] magnitude;
    logic [MAG_W-1:0] signed_term;

    // Encode one Booth digit
    assign window = multiplier_ext[2*digit+:3];
    assign select_one = window[1] ^ window[0];
    assign select_two = (window == 3'b011) || (window == 3'b100);
    assign negate = window[2];

    // Select the multiple of the multiplicand
    always_comb begin
      magnitude = '0;
      if (select_one) begin
        magnitude = multiplicand_ext;
      end else if (select_two) begin
        magnitude = {multiplicand_ext[MAG_W-2:0], 1'b0};
      end
    end

    // Invert for a negative digit and add the carry separately
    assign signed_term = negate ? ~magnitude : magnitude;
    assign partial[digit] = PROD_W'({{(PROD_W - MAG_W) {signed_term[MAG_W-1]}}, signed_term}
                                    << (2 * digit));
    assign correction[digit] = PROD_W'({{(PROD_W - 1) {1'b0}}, negate} << (2 * digit));
  end

  // Sum the partial products
  always_comb begin
    product = '0;
    for (int unsigned digit = 0; digit < NUM_DIGITS; digit++) begin
      product = product + partial[digit] + correction[digit];
    end
  end

endmodule
