// Register address decoder

module blh_reg_decode
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input  logic            [ADDR_W-1:0] addr,
    output blh_reg_decode_t              decode
);

  localparam logic [3:0] SPACE_GLOBAL = 4'h0;
  localparam logic [3:0] SPACE_WINDOW = 4'h1;
  localparam int unsigned TABLE_PART_LSB = 9;
  localparam int unsigned TABLE_ENTRY_LSB = 5;

  logic [11:0] byte_offset;
  logic [7:0] window_offset;
  logic [3:0] window_partition;
  logic [5:0] table_partition;
  logic [TABLE_PART_W-1:0] table_part;
  logic unused_byte_lane;

  // Byte lane bits are ignored
  assign unused_byte_lane = ^addr[1:0];

  assign byte_offset = {addr[11:2], 2'b00};
  assign window_offset = {addr[7:2], 2'b00};
  assign window_partition = addr[11:8];
  assign table_partition = addr[14:TABLE_PART_LSB];
  assign table_part = addr[4:2];

  always_comb begin
    decode = '0;
    decode.read_src = READ_ZERO;
    decode.write_dst = WRITE_NONE;
    decode.entry = addr[TABLE_ENTRY_LSB+:INTERVAL_W];
    decode.table_part = table_part;

    // Interval tables
    if (addr[15]) begin
      decode.table_space = 1'b1;
      decode.partition   = table_partition[PART_W-1:0];
      if (int'(table_partition) < NUM_PARTITIONS && int'(table_part) < TABLE_PARTS) begin
        decode.mapped = 1'b1;
        decode.read_src = READ_TABLE;
        decode.write_dst = WRITE_TABLE;
      end

      // Partition windows
    end else if (addr[15:12] == SPACE_WINDOW) begin
      decode.partition = window_partition[PART_W-1:0];
      if (int'(window_partition) < NUM_PARTITIONS) begin
        decode.mapped = 1'b1;
        decode.config_type = 1'b1;
        decode.read_src = READ_WINDOW;
        decode.write_dst = WRITE_WINDOW;
        case (window_offset)
          8'h00: decode.window_index = WIN_IDX_W'(WIN_RUN_CTRL);
          8'h04: decode.window_index = WIN_IDX_W'(WIN_TIMING);
          8'h08: decode.window_index = WIN_IDX_W'(WIN_CAPTURE);
          8'h0C: decode.window_index = WIN_IDX_W'(WIN_STAGGER);
          8'h10: decode.window_index = WIN_IDX_W'(WIN_RATIO);
          8'h14: decode.window_index = WIN_IDX_W'(WIN_ATE);
          8'h18: begin
            decode.window_index = WIN_IDX_W'(WIN_EXPECTED_CRC);
            decode.config_type  = 1'b0;
          end
          8'h20: begin
            decode.read_src = READ_RESULT;
            decode.write_dst = WRITE_NONE;
            decode.config_type = 1'b0;
          end
          8'h24: begin
            decode.read_src = READ_STATUS;
            decode.write_dst = WRITE_NONE;
            decode.config_type = 1'b0;
          end
          default: begin
            if (window_offset >= 8'h40 && window_offset < 8'h40 + 8'(4 * MASK_WORDS)) begin
              decode.window_index = WIN_IDX_W'(WIN_CHAIN_MASK + int'(addr[4:2]));
            end else if (window_offset >= 8'h60 && window_offset < 8'h60 + 8'(4 * WEIGHT_WORDS)) begin
              decode.window_index = WIN_IDX_W'(WIN_WEIGHT + int'(addr[3:2]));
            end else begin
              decode = '0;
              decode.read_src = READ_ZERO;
              decode.write_dst = WRITE_NONE;
            end
          end
        endcase
      end

      // Global registers
    end else if (addr[15:12] == SPACE_GLOBAL) begin
      decode.mapped = 1'b1;
      case (byte_offset)
        12'h000: decode.read_src = READ_ID;
        12'h004: decode.read_src = READ_BUILD;
        12'h008: decode.read_src = READ_CHAINS;
        12'h010: begin
          decode.read_src  = READ_LOCK;
          decode.write_dst = WRITE_LOCK;
        end
        12'h030: decode.write_dst = WRITE_CMD_START;
        12'h034: decode.write_dst = WRITE_CMD_ABORT;
        12'h038: decode.write_dst = WRITE_CMD_RECOVER;
        12'h03C: decode.write_dst = WRITE_CMD_KEYON;
        12'h050: begin
          decode.read_src  = READ_IRQ_STATUS;
          decode.write_dst = WRITE_IRQ_CLEAR;
        end
        12'h060: decode.read_src = READ_PENDING;
        12'h064: decode.read_src = READ_RUNNING;
        12'h068: decode.read_src = READ_HELD;
        12'h06C: decode.read_src = READ_COUNTED;
        12'h070: decode.read_src = READ_OUT_OF_SERVICE;
        12'h074: decode.read_src = READ_FAULTED;
        12'h080: decode.read_src = READ_LOG_STATUS;
        12'h084: decode.read_src = READ_LOG_INFO;
        12'h088: decode.read_src = READ_LOG_EXP_LO;
        12'h08C: decode.read_src = READ_LOG_EXP_HI;
        12'h090: decode.read_src = READ_LOG_ACT_LO;
        12'h094: decode.read_src = READ_LOG_ACT_HI;
        12'h098: decode.write_dst = WRITE_LOG_POP;
        default: begin
          decode.mapped = 1'b0;
        end
      endcase

      // Stored global words
      if (!decode.mapped) begin
        decode.mapped = 1'b1;
        decode.config_type = 1'b1;
        decode.read_src = READ_GLOBAL;
        decode.write_dst = WRITE_GLOBAL;
        case (byte_offset)
          12'h014: decode.global_index = GLB_IDX_W'(GLB_BUDGET);
          12'h018: decode.global_index = GLB_IDX_W'(GLB_HOLD_LIMIT);
          12'h01C: decode.global_index = GLB_IDX_W'(GLB_TIMER_PERIOD);
          12'h020: decode.global_index = GLB_IDX_W'(GLB_KEYON_MASK);
          12'h024: decode.global_index = GLB_IDX_W'(GLB_PERIODIC_MASK);
          12'h028: begin
            decode.global_index = GLB_IDX_W'(GLB_UPDATE_MASK);
            decode.config_type  = 1'b0;
          end
          12'h040: decode.global_index = GLB_IDX_W'(GLB_QUIESCE_TIMEOUT);
          12'h044: decode.global_index = GLB_IDX_W'(GLB_RESET_TIMEOUT);
          12'h048: decode.global_index = GLB_IDX_W'(GLB_LOG_STALL_LIMIT);
          12'h04C: decode.global_index = GLB_IDX_W'(GLB_RERUN_LIMIT);
          12'h054: begin
            decode.global_index = GLB_IDX_W'(GLB_IRQ_ENABLE);
            decode.config_type  = 1'b0;
          end
          default: begin
            if (byte_offset >= 12'h0A0 && byte_offset < 12'h0A0 + 12'(4 * NUM_GROUPS)) begin
              decode.global_index = GLB_IDX_W'(GLB_ATE_OWNER + int'(byte_offset[3:2]));
              decode.write_dst = WRITE_ATE_OWNER;
            end else if (byte_offset >= 12'h100 &&
                         byte_offset < 12'h100 + 12'(4 * NUM_PARTITIONS)) begin
              decode.global_index = GLB_IDX_W'(GLB_PART_COST + int'(byte_offset[5:2]));
            end else begin
              decode = '0;
              decode.read_src = READ_ZERO;
              decode.write_dst = WRITE_NONE;
            end
          end
        endcase
      end
    end
  end

endmodule
