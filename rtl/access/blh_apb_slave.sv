// APB4 slave

module blh_apb_slave
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic guard_freeze,

    // APB4
    input  logic                PSEL,
    input  logic                PENABLE,
    input  logic                PWRITE,
    input  logic [  ADDR_W-1:0] PADDR,
    input  logic [  DATA_W-1:0] PWDATA,
    input  logic [DATA_W/8-1:0] PSTRB,
    output logic [  DATA_W-1:0] PRDATA,
    output logic                PREADY,
    output logic                PSLVERR,

    // Register file
    output blh_reg_req_t apb_req,
    input  logic         apb_grant,
    input  logic         apb_write_error,
    input  blh_reg_rsp_t read_rsp
);

  logic access_phase;
  logic issued_q;
  logic write_done_q;
  logic write_error_q;
  logic read_done;
  logic transfer_end;

  assign access_phase = PSEL && PENABLE;

  // Request once per transfer, held until granted
  always_comb begin
    apb_req = '0;
    apb_req.valid = access_phase && !issued_q;
    apb_req.write = PWRITE;
    apb_req.addr = PADDR;
    apb_req.wdata = PWDATA;
    apb_req.strb = PSTRB;
  end

  assign read_done = read_rsp.valid && !read_rsp.tap;
  assign PREADY = !guard_freeze && (write_done_q || read_done);
  assign transfer_end = access_phase && PREADY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      write_done_q <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      if (transfer_end) begin
        issued_q <= 1'b0;
      end else if (apb_req.valid && apb_grant) begin
        issued_q <= 1'b1;
      end
      write_done_q <= apb_req.valid && apb_grant && PWRITE;
      if (apb_req.valid && apb_grant && PWRITE) begin
        write_error_q <= apb_write_error;
      end
    end
  end

  // Read data and error only with PREADY
  assign PRDATA  = (PREADY && read_done) ? read_rsp.rdata : '0;
  assign PSLVERR = PREADY && (write_done_q ? write_error_q : read_rsp.error);

endmodule
