// APB4 slave

module blh_apb_slave
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic rst_n,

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
    output blh_reg_req_t    apb_req,
    output blh_reg_decode_t apb_decode,
    input  logic            apb_grant,
    input  logic            apb_write_error,
    input  blh_reg_rsp_t    read_rsp
);

  logic access_phase;
  logic capture;
  logic pending_q;
  logic issued_q;
  logic write_q;
  logic [ADDR_W-1:0] addr_q;
  logic [DATA_W-1:0] wdata_q;
  logic [DATA_W/8-1:0] strb_q;
  blh_reg_decode_t port_decode;
  blh_reg_decode_t decode_q;
  logic write_done_q;
  logic write_error_q;
  logic read_done;
  logic transfer_end;

  assign access_phase = PSEL && PENABLE;

  // Take the request in the setup phase, so the decode and write checks start
  // from flops with the same waits. A transfer first seen in its access phase,
  // as after a reset that ends mid-transfer, is taken there one cycle late.
  assign capture = PSEL && !pending_q && !issued_q;

  blh_reg_decode u_decode (
      .addr  (PADDR),
      .decode(port_decode)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      issued_q  <= 1'b0;
    end else begin
      if (capture) begin
        pending_q <= 1'b1;
      end else if (apb_grant) begin
        pending_q <= 1'b0;
      end
      if (transfer_end) begin
        issued_q <= 1'b0;
      end else if (apb_grant) begin
        issued_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q  <= 1'b0;
      addr_q   <= '0;
      wdata_q  <= '0;
      strb_q   <= '0;
      decode_q <= '0;
    end else if (capture) begin
      write_q  <= PWRITE;
      addr_q   <= PADDR;
      wdata_q  <= PWDATA;
      strb_q   <= PSTRB;
      decode_q <= port_decode;
    end
  end

  // Request once per transfer, held until granted
  always_comb begin
    apb_req = '0;
    apb_req.valid = pending_q;
    apb_req.write = write_q;
    apb_req.addr = addr_q;
    apb_req.wdata = wdata_q;
    apb_req.strb = strb_q;
  end

  assign apb_decode = decode_q;

  // Complete a granted transfer even while the guard is frozen. The register
  // file grants nothing once the freeze is up, and the core reset follows the
  // freeze late enough for a read granted just before it to return, so every
  // transfer either lands and completes before the reset or is carried out
  // once after it.
  assign read_done = read_rsp.valid && !read_rsp.tap;
  assign PREADY = write_done_q || read_done;
  assign transfer_end = access_phase && PREADY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_done_q  <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      write_done_q <= apb_grant && write_q;
      if (apb_grant && write_q) begin
        write_error_q <= apb_write_error;
      end
    end
  end

  // Read data and error only with PREADY
  assign PRDATA  = (PREADY && read_done) ? read_rsp.rdata : '0;
  assign PSLVERR = PREADY && (write_done_q ? write_error_q : read_rsp.error);

endmodule
