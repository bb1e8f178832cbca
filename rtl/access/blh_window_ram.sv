// Shadow window RAM

module blh_window_ram
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register file
    input  logic                 reg_enable,
    input  logic                 reg_write,
    input  logic [   PART_W-1:0] reg_partition,
    input  logic [WIN_IDX_W-1:0] reg_index,
    input  logic [   DATA_W-1:0] reg_strobe_mask,
    input  logic [   DATA_W-1:0] reg_write_data,
    output logic                 merge_busy,

    // Snapshot engine
    input logic                 snap_enable,
    input logic [   PART_W-1:0] snap_partition,
    input logic [WIN_IDX_W-1:0] snap_index,

    // Word of the last read, its reset value until first written
    output logic [DATA_W-1:0] read_data
);

  logic reg_merge;
  logic merge_q;
  logic [PART_W-1:0] merge_partition_q;
  logic [WIN_IDX_W-1:0] merge_index_q;
  logic [DATA_W-1:0] merge_mask_q;
  logic [DATA_W-1:0] merge_data_q;
  logic ram_enable;
  logic ram_write;
  logic [PART_W-1:0] ram_partition;
  logic [WIN_IDX_W-1:0] ram_index;
  logic [DATA_W-1:0] ram_write_data;
  logic [DATA_W-1:0] ram_stored_data;
  logic [DATA_W-1:0] ram_read_data;
  logic [WIN_WORDS-1:0] ram_word;
  logic [NUM_PARTITIONS-1:0][WIN_WORDS-1:0] written_q;
  logic read_written_q;
  logic [WIN_IDX_W-1:0] read_index_q;

  // Read a partial-strobe write's word first and write the merge next cycle.
  // The RAM has no write mask, and the port stays taken for both cycles.
  assign reg_merge = reg_enable && reg_write && reg_strobe_mask != '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= 1'b0;
    end else begin
      merge_q <= reg_merge;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_merge) begin
      merge_partition_q <= reg_partition;
      merge_index_q <= reg_index;
      merge_mask_q <= reg_strobe_mask;
      merge_data_q <= reg_write_data;
    end
  end

  assign merge_busy = merge_q;

  // Share the port, the merge first. The users never meet otherwise.
  always_comb begin
    ram_enable = reg_enable || snap_enable;
    ram_write = reg_enable && reg_write && !reg_merge;
    ram_partition = snap_enable ? snap_partition : reg_partition;
    ram_index = snap_enable ? snap_index : reg_index;
    ram_write_data = reg_write_data;
    if (merge_q) begin
      ram_enable = 1'b1;
      ram_write = 1'b1;
      ram_partition = merge_partition_q;
      ram_index = merge_index_q;
      ram_write_data = (read_data & ~merge_mask_q) | merge_data_q;
    end
  end

  // Store only the bits a word implements
  assign ram_stored_data = ram_write_data & WINDOW_MASKS[ram_index];

  blh_ram_1p #(
      .DEPTH(WINDOW_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write_en  (ram_write),
      .addr      ({ram_partition, ram_index}),
      .write_data(ram_stored_data),
      .read_data (ram_read_data)
  );

  // Mark words written since the last reset. The RAM itself keeps whatever
  // it held across a reset, so these bits alone give the reset values. Only
  // the implemented words of a row keep a bit. An index past them selects no
  // bit, so that word reads zero, its reset value, like an unwritten word.
  assign ram_word = WIN_WORDS'(1) << ram_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (ram_write) begin
      written_q[ram_partition] <= written_q[ram_partition] | ram_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_written_q <= 1'b0;
      read_index_q   <= '0;
    end else if (ram_enable && !ram_write) begin
      read_written_q <= |(written_q[ram_partition] & ram_word);
      read_index_q   <= ram_index;
    end
  end

  assign read_data = read_written_q ? ram_read_data : WINDOW_RESETS[read_index_q];

endmodule
