// Table RAM macro model for gate-level runs

module fakeram7_64x256 (
    output reg [255:0] rd_out,
    input      [  5:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] storage[0:63];
  integer row;

  // Spoil the rows that a write with an unknown enable may have hit
  task corrupt_row(input [5:0] addr);
    begin
      if (^addr === 1'bx) begin
        for (row = 0; row < 64; row = row + 1) storage[row] <= 256'bx;
      end else begin
        storage[addr] <= 256'bx;
      end
    end
  endtask

  // Drive rd_out unknown after any cycle without a read, because the macro
  // leaves it undefined then and the wrapper must not rely on it
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (^addr_in === 1'bx) corrupt_row(addr_in);
      else storage[addr_in] <= wd_in;
      rd_out <= 256'bx;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= storage[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      corrupt_row(addr_in);
      rd_out <= 256'bx;
    end else begin
      rd_out <= 256'bx;
    end
  end

endmodule
