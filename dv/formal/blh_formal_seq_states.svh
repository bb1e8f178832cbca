// Partition sequencer state codes

  // Numbered as in blh_part_seq
  localparam logic [3:0] SEQ_START = 4'd0;
  localparam logic [3:0] SEQ_IDLE = 4'd1;
  localparam logic [3:0] SEQ_QUIESCE_LOW = 4'd2;
  localparam logic [3:0] SEQ_QUIESCE = 4'd3;
  localparam logic [3:0] SEQ_CLAMP = 4'd4;
  localparam logic [3:0] SEQ_SCAN_ENTRY = 4'd5;
  localparam logic [3:0] SEQ_TEST = 4'd6;
  localparam logic [3:0] SEQ_EXIT = 4'd7;
  localparam logic [3:0] SEQ_RESET_RAISE = 4'd8;
  localparam logic [3:0] SEQ_RESET_HIGH = 4'd9;
  localparam logic [3:0] SEQ_RESET_LOW = 4'd10;
  localparam logic [3:0] SEQ_RELEASE_CLAMP = 4'd11;
  localparam logic [3:0] SEQ_RELEASE = 4'd12;
  localparam logic [3:0] SEQ_DONE = 4'd13;
  localparam logic [3:0] SEQ_RECOVERY = 4'd14;
  localparam logic [3:0] SEQ_FAULTED = 4'd15;
