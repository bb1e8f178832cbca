// Table CRC

// Reflected CRC-32C, polynomial 1EDC6F41h, initial and final XOR FFFFFFFFh
class blh_crc32c_model;
  localparam bit [31:0] REFLECTED_POLY = 32'h82F6_3B78;

  bit [31:0] crc = 32'hFFFF_FFFF;

  // Restart from the initial value
  function void start();
    crc = 32'hFFFF_FFFF;
  endfunction

  // Take one byte
  function void add_byte(bit [7:0] data);
    crc ^= {24'h0, data};
    for (int unsigned i = 0; i < 8; i++) crc = (crc >> 1) ^ (crc[0] ? REFLECTED_POLY : 32'h0);
  endfunction

  // Take a 32-bit word, least significant byte first
  function void add_word(bit [31:0] data);
    for (int unsigned i = 0; i < 4; i++) add_byte(data[8*i+:8]);
  endfunction

  // Final value after the XOR
  function bit [31:0] result();
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // CRC of a byte string
  static function bit [31:0] of_bytes(bit [7:0] data[$]);
    blh_crc32c_model model = new();
    foreach (data[i]) model.add_byte(data[i]);
    return model.result();
  endfunction

  // EXPECTED_CRC of table entries 0 to count - 1
  static function bit [31:0] of_table(blh_interval_entry entries[$], int unsigned count);
    blh_crc32c_model model = new();
    for (int unsigned k = 0; k < count; k++) begin
      for (int unsigned offset = 0; offset <= 'h10; offset += 4) begin
        model.add_word(entries[k].part_word(offset));
      end
    end
    return model.result();
  endfunction
endclass
