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

  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_W-1:0] CRC_XOR_OUT = 32'hFFFF_FFFF;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_masks_t;
  typedef logic [CRC_W-1:0][DATA_BITS-1:0] data_masks_t;

  // Reflected serial update, data taken least significant bit first
  function automatic logic [CRC_W-1:0] serial_update(input logic [CRC_W-1:0] state,
                                                     input logic [DATA_BITS-1:0] bits);
    logic [CRC_W-1:0] value;
    logic feedback;
    value = state;
    for (int unsigned index = 0; index < DATA_BITS; index++) begin
      feedback = value[0] ^ bits[index];
      value = (value >> 1) ^ (feedback ? POLY_REFLECTED : '0);
    end
    return value;
  endfunction

  // Rows of the state matrix, one column per unit state vector
  function automatic state_masks_t state_masks();
    state_masks_t masks;
    logic [CRC_W-1:0] column;
    for (int unsigned in_bit = 0; in_bit < CRC_W; in_bit++) begin
      column = serial_update(CRC_W'(1) << in_bit, '0);
      for (int unsigned out_bit = 0; out_bit < CRC_W; out_bit++) begin
        masks[out_bit][in_bit] = column[out_bit];
      end
    end
    return masks;
  endfunction

  // Rows of the data matrix, one column per unit data vector
  function automatic data_masks_t data_masks();
    data_masks_t masks;
    logic [CRC_W-1:0] column;
    for (int unsigned in_bit = 0; in_bit < DATA_BITS; in_bit++) begin
      column = serial_update('0, DATA_BITS'(1) << in_bit);
      for (int unsigned out_bit = 0; out_bit < CRC_W; out_bit++) begin
        masks[out_bit][in_bit] = column[out_bit];
      end
    end
    return masks;
  endfunction

  localparam state_masks_t STATE_MASK = state_masks();
  localparam data_masks_t DATA_MASK = data_masks();

  logic [CRC_W-1:0] term_d;
  logic [CRC_W-1:0] term_q;
  logic term_valid_q;
  logic [CRC_W-1:0] state_d;
  logic [CRC_W-1:0] state_q;

  // Each bit is a parity over constant masks, so synthesis builds balanced
  // XOR trees instead of the serial chain. The CRC is linear, so the data
  // term gets a stage of its own and only the state feedback closes the loop.
  always_comb begin
    for (int unsigned out_bit = 0; out_bit < CRC_W; out_bit++) begin
      term_d[out_bit]  = ^(data & DATA_MASK[out_bit]);
      state_d[out_bit] = ^(state_q & STATE_MASK[out_bit]) ^ term_q[out_bit];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      term_q <= term_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CRC_INIT;
    end else if (clear) begin
      state_q <= CRC_INIT;
    end else if (term_valid_q) begin
      state_q <= state_d;
    end
  end

  assign busy = term_valid_q;
  assign crc  = state_q ^ CRC_XOR_OUT;

endmodule
