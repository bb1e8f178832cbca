// Shadow window RAM

module blh_window_ram
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register file
    input logic                 reg_enable,
    input logic                 reg_write,
    input logic [   PART_W-1:0] reg_partition,
    input logic [WIN_IDX_W-1:0] reg_index,
    input logic [   DATA_W-1:0] reg_write_data,

    // Snapshot engine
    input logic                 snap_enable,
    input logic [   PART_W-1:0] snap_partition,
    input logic [WIN_IDX_W-1:0] snap_index,

    // Word of the last read, its reset value until first written
    output logic [DATA_W-1:0] read_data
);

  logic ram_enable;
  logic ram_write;
  logic [PART_W-1:0] ram_partition;
  logic [WIN_IDX_W-1:0] ram_index;
  logic [DATA_W-1:0] ram_read_data;
  logic [NUM_PARTITIONS-1:0][WINDOW_ROW_WORDS-1:0] written_q;
  logic read_written_q;
  logic [WIN_IDX_W-1:0] read_index_q;

  // Share the port, the two users never meet
  assign ram_enable = reg_enable || snap_enable;
  assign ram_write = reg_enable && reg_write;
  assign ram_partition = snap_enable ? snap_partition : reg_partition;
  assign ram_index = snap_enable ? snap_index : reg_index;

  blh_ram_1p #(
      .DEPTH(WINDOW_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write_en  (ram_write),
      .addr      ({ram_partition, ram_index}),
      .write_data(reg_write_data),
      .read_data (ram_read_data)
  );

  // Mark words written since the last reset. The RAM itself keeps whatever
  // it held across a reset, so these bits alone give the reset values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (ram_write) begin
      written_q[ram_partition][ram_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_written_q <= 1'b0;
      read_index_q   <= '0;
    end else if (ram_enable && !ram_write) begin
      read_written_q <= written_q[ram_partition][ram_index];
      read_index_q   <= ram_index;
    end
  end

  assign read_data = read_written_q ? ram_read_data : WINDOW_RESETS[read_index_q];

endmodule
