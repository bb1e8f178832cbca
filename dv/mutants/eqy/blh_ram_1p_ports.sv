// RAM wrapper with its ports registered, for proofs

// A proof that reads this in place of the RAM wrapper compares the
// registered ports of both designs in every cycle, so both drive the RAM
// alike. The read data is cut at the wrapper's output, so any function of
// the ports serves, and the registered write data is used.
module blh_ram_1p #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic                                         clk,
    input  logic                                         enable,
    input  logic                                         write_en,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  logic [                            WIDTH-1:0] write_data,
    output logic [                            WIDTH-1:0] read_data
);

  logic enable_q;
  logic write_en_q;
  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr_q;

  always_ff @(posedge clk) begin
    enable_q   <= enable;
    write_en_q <= write_en;
    addr_q     <= addr;
    read_data  <= write_data;
  end

endmodule
