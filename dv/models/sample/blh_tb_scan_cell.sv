// Mux-D scan cell

module blh_tb_scan_cell (
    input  logic clk,
    input  logic scan_en,
    input  logic scan_in,
    input  logic d,
    output logic q
);

  // Scan state is loaded by shifting, so the cell has no reset
  always_ff @(posedge clk) begin
    q <= scan_en ? scan_in : d;
  end

endmodule
