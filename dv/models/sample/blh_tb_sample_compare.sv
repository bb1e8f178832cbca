// Signed 32-bit magnitude comparator

module blh_tb_sample_compare
  import blh_tb_sample_pkg::*;
(
    input  logic [PROD_W-1:0] candidate,
    input  logic [PROD_W-1:0] reference,
    input  logic [       2:0] force_equal,
    output logic              greater,
    output logic [       7:0] nibble_greater,
    output logic [       7:0] nibble_equal
);

  logic [PROD_W-1:0] candidate_biased;
  logic [PROD_W-1:0] reference_biased;
  logic [3:0] byte_greater;
  logic [3:1] byte_equal;
  logic [1:0] half_greater;
  logic upper_half_equal;

  // Flip the sign bits so that an unsigned compare orders signed values
  assign candidate_biased = {~candidate[PROD_W-1], candidate[PROD_W-2:0]};
  assign reference_biased = {~reference[PROD_W-1], reference[PROD_W-2:0]};

  // Compare nibbles
  for (genvar nibble = 0; nibble < 8; nibble++) begin : g_nibble
    assign nibble_greater[nibble] = candidate_biased[4*nibble+:4] > reference_biased[4*nibble+:4];
    assign nibble_equal[nibble]   = candidate_biased[4*nibble+:4] == reference_biased[4*nibble+:4];
  end

  // Merge into bytes; a control point can take the upper nibble as equal
  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_byte
    logic upper_equal;

    assign upper_equal = nibble_equal[2*byte_index+1] || force_equal[0];
    assign byte_greater[byte_index] = nibble_greater[2*byte_index+1]
        || (upper_equal && nibble_greater[2*byte_index]);
    if (byte_index > 0) begin : g_equal
      assign byte_equal[byte_index] = nibble_equal[2*byte_index+1] && nibble_equal[2*byte_index];
    end
  end

  // Merge into halves
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic upper_equal;

    assign upper_equal = byte_equal[2*half+1] || force_equal[1];
    assign half_greater[half] = byte_greater[2*half+1] || (upper_equal && byte_greater[2*half]);
  end

  // Merge the halves
  assign upper_half_equal = byte_equal[3] && byte_equal[2];
  assign greater = half_greater[1] || ((upper_half_equal || force_equal[2]) && half_greater[0]);

endmodule
