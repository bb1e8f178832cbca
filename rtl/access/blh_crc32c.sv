// CRC-32C over table entries

module blh_crc32c #(
    parameter int unsigned DATA_BITS = 160
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 data_valid,
    input  logic [DATA_BITS-1:0] data,
    output logic                 busy,
    output logic [         31:0] crc
);

  localparam logic [31:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_XOR_OUT = 32'hFFFF_FFFF;

  logic [31:0] term_q;
  logic term_valid_q;
  logic [31:0] state_q;

  // Reflected update, data taken least significant bit first
  function automatic logic [31:0] crc_update(input logic [31:0] state,
                                             input logic [DATA_BITS-1:0] bits);
    logic [31:0] value;
    logic feedback;
    value = state;
    for (int unsigned index = 0; index < DATA_BITS; index++) begin
      feedback = value[0] ^ bits[index];
      value = (value >> 1) ^ (feedback ? POLY_REFLECTED : 32'h0);
    end
    return value;
  endfunction

  // Split the update, because the CRC is linear. The data term is one XOR
  // stage of its own, and only the 32-bit state feedback closes the loop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      term_q <= crc_update(32'h0, data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CRC_INIT;
    end else if (clear) begin
      state_q <= CRC_INIT;
    end else if (term_valid_q) begin
      state_q <= crc_update(state_q, '0) ^ term_q;
    end
  end

  assign busy = term_valid_q;
  assign crc  = state_q ^ CRC_XOR_OUT;

endmodule
