// One-port RAM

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

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 256;

`ifdef SYNTHESIS
  localparam bit SYNTHESIS_VIEW = 1'b1;
`else
  localparam bit SYNTHESIS_VIEW = 1'b0;
`endif

  // Map big arrays to a macro in synthesis only, so simulation needs no model
  localparam bit USE_MACRO = SYNTHESIS_VIEW && (DEPTH * WIDTH > FLOP_MAX_BITS);

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] storage_q[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write_en) begin
        storage_q[addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write_en) begin
        read_data <= storage_q[addr];
      end
    end

  end else begin : g_macro
    logic [MACRO_WIDTH-1:0] macro_write_data;
    logic [MACRO_WIDTH-1:0] macro_read_data;
    logic read_pending_q;
    logic [WIDTH-1:0] read_hold_q;

    assign macro_write_data = MACRO_WIDTH'(write_data);

    // Pick the ASAP7 macro
    if (DEPTH == 256 && WIDTH <= MACRO_WIDTH) begin : g_256x256
      fakeram7_256x256 u_ram (
          .rd_out (macro_read_data),
          .addr_in(addr),
          .we_in  (write_en),
          .wd_in  (macro_write_data),
          .clk    (clk),
          .ce_in  (enable)
      );
    end else if (DEPTH == 64 && WIDTH <= MACRO_WIDTH) begin : g_64x256
      fakeram7_64x256 u_ram (
          .rd_out (macro_read_data),
          .addr_in(addr),
          .we_in  (write_en),
          .wd_in  (macro_write_data),
          .clk    (clk),
          .ce_in  (enable)
      );
    end else if (DEPTH == 512 && WIDTH <= 32) begin : g_2x256x32
      logic [1:0][31:0] bank_read_data;
      logic bank_q;

      // Two banks on the top address bit
      for (genvar bank = 0; bank < 2; bank++) begin : g_bank
        fakeram7_256x32 u_ram (
            .rd_out (bank_read_data[bank]),
            .addr_in(addr[7:0]),
            .we_in  (write_en),
            .wd_in  (macro_write_data[31:0]),
            .clk    (clk),
            .ce_in  (enable && (addr[8] == 1'(bank)))
        );
      end

      always_ff @(posedge clk) begin
        if (enable && !write_en) begin
          bank_q <= addr[8];
        end
      end

      assign macro_read_data = MACRO_WIDTH'(bank_read_data[bank_q]);
    end else begin : g_no_macro
      $error("blh_ram_1p: no ASAP7 macro for %0d x %0d bits", DEPTH, WIDTH);
    end

    // Keep the last read word, because the macro output is undefined after a
    // cycle without a read. These flops carry data only and take no reset.
    always_ff @(posedge clk) begin
      read_pending_q <= enable && !write_en;
    end

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        read_hold_q <= macro_read_data[WIDTH-1:0];
      end
    end

    assign read_data = read_pending_q ? macro_read_data[WIDTH-1:0] : read_hold_q;
  end

endmodule
