// Square unit

module blh_tb_sample_square
  import blh_tb_sample_pkg::*;
(
    input  logic [DATA_W-1:0] operand,
    output logic [PROD_W-1:0] square
);

  logic [DATA_W-1:0] magnitude;
  logic [DATA_W-1:0][PROD_W-1:0] row;

  // Take the magnitude; 8000h gives 8000h unsigned
  assign magnitude = operand[DATA_W-1] ? DATA_W'(-$signed(operand)) : operand;

  // Fold the symmetric partial products into one row per bit
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_row
    logic [PROD_W-1:0] diagonal;
    logic [PROD_W-1:0] upper;

    assign diagonal = PROD_W'(1) << (2 * bit_index);
    if (bit_index < DATA_W - 1) begin : g_upper
      assign upper = PROD_W'(magnitude >> (bit_index + 1)) << (2 * bit_index + 2);
    end else begin : g_top
      assign upper = '0;
    end
    assign row[bit_index] = magnitude[bit_index] ? (upper | diagonal) : '0;
  end

  // Sum the rows
  always_comb begin
    square = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      square = square + row[bit_index];
    end
  end

endmodule
