// APB4 master rules for the proofs

module blh_formal_apb_master
  import blh_pkg::*;
(
    input  logic                clk,
    input  logic                por_n,
    input  logic                started,
    input  logic                PSEL,
    input  logic                PENABLE,
    input  logic                PWRITE,
    input  logic [  ADDR_W-1:0] PADDR,
    input  logic [  DATA_W-1:0] PWDATA,
    input  logic [DATA_W/8-1:0] PSTRB,
    input  logic                PREADY,
    output logic                in_transfer_q,
    output logic                write_q,
    output logic [  ADDR_W-1:0] addr_q,
    output logic [  DATA_W-1:0] wdata_q,
    output logic [DATA_W/8-1:0] strb_q
);

  // Remember the transfer in progress. The master is not reset by the warm
  // reset, so a transfer runs on across it.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      in_transfer_q <= 1'b0;
      write_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      strb_q <= '0;
    end else begin
      in_transfer_q <= PSEL && !(PENABLE && PREADY);
      if (PSEL && !PENABLE) begin
        write_q <= PWRITE;
        addr_q  <= PADDR;
        wdata_q <= PWDATA;
        strb_q  <= PSTRB;
      end
    end
  end

  // Hold the transfer steady until PREADY
  always_comb begin
    if (started) begin
      if (in_transfer_q) begin
        assume (PSEL && PENABLE);
        assume (PWRITE == write_q && PADDR == addr_q && PWDATA == wdata_q && PSTRB == strb_q);
      end else begin
        assume (!PENABLE);
      end
    end
  end

endmodule
