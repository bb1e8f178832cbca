// Register addresses

class blh_top_regs;
  localparam bit [15:0] ID = 16'h000;
  localparam bit [15:0] BUILD = 16'h004;
  localparam bit [15:0] CHAINS = 16'h008;
  localparam bit [15:0] LOCK = 16'h010;
  localparam bit [15:0] BUDGET = 16'h014;
  localparam bit [15:0] HOLD_LIMIT = 16'h018;
  localparam bit [15:0] TIMER_PERIOD = 16'h01C;
  localparam bit [15:0] KEYON_MASK = 16'h020;
  localparam bit [15:0] PERIODIC_MASK = 16'h024;
  localparam bit [15:0] UPDATE_MASK = 16'h028;
  localparam bit [15:0] CMD_START = 16'h030;
  localparam bit [15:0] CMD_ABORT = 16'h034;
  localparam bit [15:0] CMD_RECOVER = 16'h038;
  localparam bit [15:0] CMD_KEYON = 16'h03C;
  localparam bit [15:0] QUIESCE_TIMEOUT = 16'h040;
  localparam bit [15:0] RESET_TIMEOUT = 16'h044;
  localparam bit [15:0] LOG_STALL_LIMIT = 16'h048;
  localparam bit [15:0] RERUN_LIMIT = 16'h04C;
  localparam bit [15:0] IRQ_STATUS = 16'h050;
  localparam bit [15:0] IRQ_ENABLE = 16'h054;
  localparam bit [15:0] PENDING = 16'h060;
  localparam bit [15:0] RUNNING = 16'h064;
  localparam bit [15:0] HELD = 16'h068;
  localparam bit [15:0] COUNTED = 16'h06C;
  localparam bit [15:0] OUT_OF_SERVICE = 16'h070;
  localparam bit [15:0] FAULTED = 16'h074;
  localparam bit [15:0] FAILLOG_STATUS = 16'h080;
  localparam bit [15:0] FAILLOG_INFO = 16'h084;
  localparam bit [15:0] FAILLOG_EXP_LO = 16'h088;
  localparam bit [15:0] FAILLOG_EXP_HI = 16'h08C;
  localparam bit [15:0] FAILLOG_ACT_LO = 16'h090;
  localparam bit [15:0] FAILLOG_ACT_HI = 16'h094;
  localparam bit [15:0] FAILLOG_POP = 16'h098;

  // Window offsets
  localparam bit [7:0] RUN_CTRL = 8'h00;
  localparam bit [7:0] TIMING = 8'h04;
  localparam bit [7:0] EXPECTED_CRC = 8'h18;
  localparam bit [7:0] RESULT = 8'h20;
  localparam bit [7:0] STATUS = 8'h24;

  static function bit [15:0] ate_owner(int unsigned group);
    return 16'(16'h0A0 + 4 * group);
  endfunction

  static function bit [15:0] part_cost(int unsigned partition);
    return 16'(16'h100 + 4 * partition);
  endfunction

  static function bit [15:0] window(int unsigned partition, int unsigned offset);
    return 16'(16'h1000 + 16'h100 * partition + offset);
  endfunction

  static function bit [15:0] table_part(int unsigned partition, int unsigned entry,
                                        int unsigned offset);
    return 16'(16'h8000 + 16'h200 * partition + 16'h20 * entry + offset);
  endfunction
endclass
