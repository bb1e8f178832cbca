// Access unit definitions

package blh_access_pkg;

  import blh_build_pkg::*;
  import blh_pkg::*;

  // Register space layout
  localparam int unsigned TABLE_PART_W = 3;
  localparam int unsigned TABLE_PARTS = 5;
  localparam int unsigned OWNER_PART_W = 4;
  localparam int unsigned ATE_BASE_W = 2;
  localparam int unsigned STAGED_PARTS = 4;

  // TAP register-access data register
  localparam int unsigned REGACC_W = 50;
  localparam int unsigned REGACC_OP_W = 2;
  localparam int unsigned REGACC_ADDR_LSB = 2;
  localparam int unsigned REGACC_DATA_LSB = 18;
  localparam logic [REGACC_OP_W-1:0] REGACC_READ = 2'd1;
  localparam logic [REGACC_OP_W-1:0] REGACC_WRITE = 2'd2;

  // Stored global words
  localparam int unsigned GLB_BUDGET = 0;
  localparam int unsigned GLB_HOLD_LIMIT = 1;
  localparam int unsigned GLB_TIMER_PERIOD = 2;
  localparam int unsigned GLB_KEYON_MASK = 3;
  localparam int unsigned GLB_PERIODIC_MASK = 4;
  localparam int unsigned GLB_UPDATE_MASK = 5;
  localparam int unsigned GLB_QUIESCE_TIMEOUT = 6;
  localparam int unsigned GLB_RESET_TIMEOUT = 7;
  localparam int unsigned GLB_LOG_STALL_LIMIT = 8;
  localparam int unsigned GLB_RERUN_LIMIT = 9;
  localparam int unsigned GLB_IRQ_ENABLE = 10;
  localparam int unsigned GLB_ATE_OWNER = 11;
  localparam int unsigned GLB_PART_COST = GLB_ATE_OWNER + NUM_GROUPS;
  localparam int unsigned GLB_WORDS = GLB_PART_COST + NUM_PARTITIONS;
  localparam int unsigned GLB_IDX_W = $clog2(GLB_WORDS);

  // Stored window words of one partition
  localparam int unsigned WIN_RUN_CTRL = 0;
  localparam int unsigned WIN_TIMING = 1;
  localparam int unsigned WIN_CAPTURE = 2;
  localparam int unsigned WIN_STAGGER = 3;
  localparam int unsigned WIN_RATIO = 4;
  localparam int unsigned WIN_ATE = 5;
  localparam int unsigned WIN_EXPECTED_CRC = 6;
  localparam int unsigned WIN_CHAIN_MASK = 7;
  localparam int unsigned WIN_WEIGHT = WIN_CHAIN_MASK + MASK_WORDS;
  localparam int unsigned WIN_WORDS = WIN_WEIGHT + WEIGHT_WORDS;
  localparam int unsigned WIN_IDX_W = $clog2(WIN_WORDS);

  // Shadow window RAM, one row per partition
  localparam int unsigned WINDOW_ROW_WORDS = 1 << WIN_IDX_W;
  localparam int unsigned WINDOW_DEPTH = NUM_PARTITIONS * WINDOW_ROW_WORDS;
  localparam int unsigned WINDOW_ADDR_W = PART_W + WIN_IDX_W;

  // Run words built from the window. The run fields below the chain mask come
  // from the first six window words, and the mask and weight words follow as
  // they are stored, shifted up by the bits that the run fields leave over.
  localparam int unsigned RUN_HEADER_W = RUN_CFG_W - NUM_CHAINS - 4 * NUM_WEIGHT_GROUPS;
  localparam int unsigned RUN_HEADER_WORDS = RUN_HEADER_W / DATA_W;
  localparam int unsigned RUN_CARRY_W = RUN_HEADER_W % DATA_W;

  // Table word parts
  localparam logic [TABLE_PART_W-1:0] PART_SEED_LO = 3'd0;
  localparam logic [TABLE_PART_W-1:0] PART_SEED_HI = 3'd1;
  localparam logic [TABLE_PART_W-1:0] PART_GOLDEN_LO = 3'd2;
  localparam logic [TABLE_PART_W-1:0] PART_GOLDEN_HI = 3'd3;
  localparam logic [TABLE_PART_W-1:0] PART_CONTROL = 3'd4;

  // What a decoded address reads
  typedef enum logic [4:0] {
    READ_ZERO,
    READ_ID,
    READ_BUILD,
    READ_CHAINS,
    READ_LOCK,
    READ_GLOBAL,
    READ_IRQ_STATUS,
    READ_PENDING,
    READ_RUNNING,
    READ_HELD,
    READ_COUNTED,
    READ_OUT_OF_SERVICE,
    READ_FAULTED,
    READ_LOG_STATUS,
    READ_LOG_INFO,
    READ_LOG_EXP_LO,
    READ_LOG_EXP_HI,
    READ_LOG_ACT_LO,
    READ_LOG_ACT_HI,
    READ_WINDOW,
    READ_RESULT,
    READ_STATUS,
    READ_TABLE
  } blh_read_src_e;

  // What a decoded address does on a write
  typedef enum logic [3:0] {
    WRITE_NONE,
    WRITE_LOCK,
    WRITE_GLOBAL,
    WRITE_ATE_OWNER,
    WRITE_WINDOW,
    WRITE_CMD_START,
    WRITE_CMD_ABORT,
    WRITE_CMD_RECOVER,
    WRITE_CMD_KEYON,
    WRITE_IRQ_CLEAR,
    WRITE_LOG_POP,
    WRITE_TABLE
  } blh_write_dst_e;

  // Decoded register address
  typedef struct packed {
    logic mapped;
    logic config_type;
    logic table_space;
    blh_read_src_e read_src;
    blh_write_dst_e write_dst;
    logic [GLB_IDX_W-1:0] global_index;
    logic [PART_W-1:0] partition;
    logic [WIN_IDX_W-1:0] window_index;
    logic [INTERVAL_W-1:0] entry;
    logic [TABLE_PART_W-1:0] table_part;
  } blh_reg_decode_t;

  // One register-file access
  typedef struct packed {
    logic valid;
    logic write;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [DATA_W/8-1:0] strb;
  } blh_reg_req_t;

  // Read reply from the register file
  typedef struct packed {
    logic valid;
    logic tap;
    logic error;
    logic [DATA_W-1:0] rdata;
  } blh_reg_rsp_t;

  // Implemented bits of a stored global word
  function automatic logic [DATA_W-1:0] global_mask(input int unsigned index);
    logic [DATA_W-1:0] part_mask;
    part_mask = DATA_W'((64'd1 << NUM_PARTITIONS) - 1);
    if (index >= GLB_PART_COST) begin
      return 32'h0000_03FF;
    end
    if (index >= GLB_ATE_OWNER) begin
      return 32'h0000_010F;
    end
    case (index)
      GLB_BUDGET: return 32'h0000_FFFF;
      GLB_HOLD_LIMIT: return 32'hFFFF_FFFF;
      GLB_TIMER_PERIOD: return 32'hFFFF_FFFF;
      GLB_KEYON_MASK: return part_mask;
      GLB_PERIODIC_MASK: return part_mask;
      GLB_UPDATE_MASK: return part_mask;
      GLB_QUIESCE_TIMEOUT: return 32'h0000_FFFF;
      GLB_RESET_TIMEOUT: return 32'h0000_FFFF;
      GLB_LOG_STALL_LIMIT: return 32'h0000_FFFF;
      GLB_RERUN_LIMIT: return 32'h00FF_FFFF;
      GLB_IRQ_ENABLE: return 32'h0000_001F;
      default: return '0;
    endcase
  endfunction

  // Reset value of a stored global word
  function automatic logic [DATA_W-1:0] global_reset(input int unsigned index);
    case (index)
      GLB_BUDGET: return 32'h0000_FFFF;
      GLB_HOLD_LIMIT: return 32'hFFFF_FFFF;
      GLB_QUIESCE_TIMEOUT: return 32'h0000_FFFF;
      GLB_RESET_TIMEOUT: return 32'h0000_FFFF;
      GLB_LOG_STALL_LIMIT: return 32'h0000_0100;
      GLB_RERUN_LIMIT: return 32'h00FF_FFFF;
      default: return '0;
    endcase
  endfunction

  // Implemented bits of a stored window word
  function automatic logic [DATA_W-1:0] window_mask(input int unsigned index);
    if (index >= WIN_CHAIN_MASK) begin
      return 32'hFFFF_FFFF;
    end
    case (index)
      WIN_RUN_CTRL: return 32'h0000_07F7 | (DATA_W'((64'd1 << LEN_W) - 1) << 16);
      WIN_TIMING: return 32'h0000_03FF;
      WIN_CAPTURE: return DATA_W'((64'd1 << (3 * NUM_DOMAINS)) - 1);
      WIN_STAGGER: return DATA_W'((64'd1 << (4 * NUM_DOMAINS)) - 1);
      WIN_RATIO: return DATA_W'((64'd1 << (2 * NUM_DOMAINS)) - 1);
      WIN_ATE: return 32'h0000_0F33;
      WIN_EXPECTED_CRC: return 32'hFFFF_FFFF;
      default: return '0;
    endcase
  endfunction

  // Reset value of a stored window word
  function automatic logic [DATA_W-1:0] window_reset(input int unsigned index);
    logic [DATA_W-1:0] value;
    value = '0;
    case (index)
      WIN_TIMING: value = 32'h0000_0011;
      WIN_CAPTURE: begin
        for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
          value[3*domain+:3] = 3'd1;
        end
      end
      WIN_STAGGER: begin
        for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
          value[4*domain+:4] = 4'(domain);
        end
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // Window words as constants, one row long
  typedef logic [WINDOW_ROW_WORDS-1:0][DATA_W-1:0] blh_window_row_t;

  function automatic blh_window_row_t window_masks();
    blh_window_row_t row;
    row = '0;
    for (int unsigned index = 0; index < WIN_WORDS; index++) begin
      row[index] = window_mask(index);
    end
    return row;
  endfunction

  function automatic blh_window_row_t window_resets();
    blh_window_row_t row;
    row = '0;
    for (int unsigned index = 0; index < WIN_WORDS; index++) begin
      row[index] = window_reset(index);
    end
    return row;
  endfunction

  localparam blh_window_row_t WINDOW_MASKS = window_masks();
  localparam blh_window_row_t WINDOW_RESETS = window_resets();

  // Place one of the first six window words into the run fields below the mask
  function automatic logic [RUN_HEADER_W-1:0] run_header_update(
      input logic [RUN_HEADER_W-1:0] header, input logic [WIN_IDX_W-1:0] index,
      input logic [DATA_W-1:0] word);
    blh_run_cfg_t cfg;
    cfg = blh_run_cfg_t'(RUN_CFG_W'(header));
    case (int'(index))
      WIN_RUN_CTRL: begin
        cfg.mode = word[0];
        cfg.diag_en = word[1];
        cfg.diag_first_only = word[2];
        cfg.num_intervals_m1 = word[7:4];
        cfg.divider_m1 = word[10:8];
        cfg.chain_len_m1 = word[16+:LEN_W];
      end
      WIN_TIMING: begin
        cfg.dead_pre  = word[3:0];
        cfg.dead_post = word[7:4];
        cfg.se_depth  = word[9:8];
      end
      WIN_CAPTURE: begin
        for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
          cfg.pulses[domain] = word[3*domain+:3];
        end
      end
      WIN_STAGGER: begin
        for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
          cfg.stagger[domain] = word[4*domain+:4];
        end
      end
      WIN_RATIO: begin
        for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
          cfg.ratio[domain] = word[2*domain+:2];
        end
      end
      WIN_ATE: begin
        cfg.ate_group_base = word[GROUP_IDX_W-1:0];
        cfg.ate_group_count_log2 = word[5:4];
        cfg.ate_init_cycles = word[11:8];
      end
      default: begin
      end
    endcase
    return RUN_HEADER_W'(cfg);
  endfunction

endpackage
