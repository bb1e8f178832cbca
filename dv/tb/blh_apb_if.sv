// APB4 master interface

interface blh_apb_if
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic clk
);

  logic PSEL;
  logic PENABLE;
  logic PWRITE;
  logic [ADDR_W-1:0] PADDR;
  logic [DATA_W-1:0] PWDATA;
  logic [3:0] PSTRB;
  logic [2:0] PPROT;
  logic [DATA_W-1:0] PRDATA;
  logic PREADY;
  logic PSLVERR;

endinterface
