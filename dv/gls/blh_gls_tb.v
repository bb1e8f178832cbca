// Gate-level testbench of the small build

`timescale 1ps / 1ps

module blh_gls_tb;

  localparam PARTS = 4;
  localparam CHAINS = 64;
  localparam DOMAINS = 2;
  localparam NUM_TP = 8;
  localparam GROUPS = 1;
  localparam MAX_LEN = 64;
  localparam HALF_PERIOD_PS = 833;
  localparam TCK_HALF_PERIOD_PS = 10000;
  localparam [1:0] REF_PHASE = 2'd3;
  // Reach stages of the small build. Every step of a warm reset comes that
  // many cycles later than it would with none (interface specification,
  // Warm reset).
`ifdef BLH_FABRIC_STAGES
  localparam REACH_STAGES = `BLH_FABRIC_STAGES;
`else
  localparam REACH_STAGES = 1;
`endif
  localparam WATCHDOG_CYCLES = 300000;

  // Case file limits
  localparam MAX_RUNS = 8;
  localparam MAX_WRITES = 256;
  localparam MAX_SHIFTS = 2048;
  localparam MAX_RECORDS = 16;

  // Result codes
  localparam [3:0] RESULT_PASS = 4'd0;
  localparam [3:0] RESULT_RECOVERED = 4'd8;

  // Registers
  localparam [15:0] REG_ID = 16'h000;
  localparam [15:0] REG_BUILD = 16'h004;
  localparam [15:0] REG_CHAINS = 16'h008;
  localparam [15:0] REG_LOCK = 16'h010;
  localparam [15:0] REG_BUDGET = 16'h014;
  localparam [15:0] REG_HOLD_LIMIT = 16'h018;
  localparam [15:0] REG_TIMER_PERIOD = 16'h01C;
  localparam [15:0] REG_KEYON_MASK = 16'h020;
  localparam [15:0] REG_PERIODIC_MASK = 16'h024;
  localparam [15:0] REG_UPDATE_MASK = 16'h028;
  localparam [15:0] REG_CMD_START = 16'h030;
  localparam [15:0] REG_CMD_ABORT = 16'h034;
  localparam [15:0] REG_QUIESCE_TIMEOUT = 16'h040;
  localparam [15:0] REG_RESET_TIMEOUT = 16'h044;
  localparam [15:0] REG_LOG_STALL_LIMIT = 16'h048;
  localparam [15:0] REG_RERUN_LIMIT = 16'h04C;
  localparam [15:0] REG_IRQ_STATUS = 16'h050;
  localparam [15:0] REG_IRQ_ENABLE = 16'h054;
  localparam [15:0] REG_PENDING = 16'h060;
  localparam [15:0] REG_RUNNING = 16'h064;
  localparam [15:0] REG_HELD = 16'h068;
  localparam [15:0] REG_COUNTED = 16'h06C;
  localparam [15:0] REG_OUT_OF_SERVICE = 16'h070;
  localparam [15:0] REG_FAULTED = 16'h074;
  localparam [15:0] REG_FAILLOG_STATUS = 16'h080;
  localparam [15:0] REG_FAILLOG_INFO = 16'h084;
  localparam [15:0] REG_FAILLOG_EXP_LO = 16'h088;
  localparam [15:0] REG_FAILLOG_EXP_HI = 16'h08C;
  localparam [15:0] REG_FAILLOG_ACT_LO = 16'h090;
  localparam [15:0] REG_FAILLOG_ACT_HI = 16'h094;
  localparam [15:0] REG_FAILLOG_POP = 16'h098;
  localparam [15:0] REG_ATE_OWNER = 16'h0A0;
  localparam [15:0] REG_PART_COST = 16'h100;
  localparam [15:0] WINDOW_BASE = 16'h1000;
  localparam [15:0] TABLE_BASE = 16'h8000;
  localparam [7:0] WIN_RESULT = 8'h20;

  // Clocks, resets and ports
  reg clk;
  reg [63:0] cycle;
  reg por_n;
  reg rst_n;
  wire phase_ref;

  reg PSEL;
  reg PENABLE;
  reg PWRITE;
  reg [15:0] PADDR;
  reg [31:0] PWDATA;
  reg [3:0] PSTRB;
  reg [2:0] PPROT;
  wire [31:0] PRDATA;
  wire PREADY;
  wire PSLVERR;

  reg tck;
  reg tms;
  reg tdi;
  reg trst_n;
  wire tdo;
  wire tdo_en;

  reg [PARTS-1:0] sm_test_req;
  reg [PARTS-1:0] sm_abort;
  wire [PARTS-1:0] sm_done;
  wire [PARTS*4-1:0] sm_result;
  wire sm_fault_valid;
  reg sm_fault_ready;
  wire [1:0] sm_fault_partition;
  wire [3:0] sm_fault_code;
  wire [3:0] sm_fault_interval;
  wire irq;

  reg [GROUPS-1:0] ate_in_valid;
  wire [GROUPS-1:0] ate_in_ready;
  reg [GROUPS*8-1:0] ate_in_data;
  wire [GROUPS-1:0] ate_out_valid;
  reg [GROUPS-1:0] ate_out_ready;
  wire [GROUPS*8-1:0] ate_out_data;

  wire [PARTS*CHAINS-1:0] part_scan_in;
  wire [PARTS*CHAINS-1:0] part_scan_out;
  wire [PARTS-1:0] part_scan_en;
  wire [PARTS*NUM_TP-1:0] part_tp_en;
  wire [PARTS*DOMAINS-1:0] part_cg_en;
  wire [PARTS-1:0] part_clamp;
  wire [PARTS-1:0] part_reset_req;
  wire [PARTS-1:0] part_reset_done;
  wire [PARTS-1:0] part_quiesce_req;
  wire [PARTS-1:0] part_quiesce_ack;

  // Partition model controls and monitors
  reg [PARTS*DOMAINS*2-1:0] ratio_codes;
  reg [PARTS*7-1:0] part_lengths;
  reg part_check_en;
  wire [PARTS*DOMAINS-1:0] domain_edge;
  wire [PARTS-1:0] shift_pulse;
  wire [PARTS-1:0] in_service;
  wire [PARTS*32-1:0] part_errors;

  // Case file contents
  reg [8*16-1:0] run_name[0:MAX_RUNS-1];
  integer run_part[0:MAX_RUNS-1];
  integer run_intervals[0:MAX_RUNS-1];
  integer run_length[0:MAX_RUNS-1];
  integer run_divider[0:MAX_RUNS-1];
  integer run_ratio0[0:MAX_RUNS-1];
  integer run_ratio1[0:MAX_RUNS-1];
  integer run_result[0:MAX_RUNS-1];
  reg [15:0] run_bitmap[0:MAX_RUNS-1];
  integer run_write_base[0:MAX_RUNS-1];
  integer run_write_count[0:MAX_RUNS-1];
  integer run_shift_base[0:MAX_RUNS-1];
  integer run_shift_count[0:MAX_RUNS-1];
  integer run_record_base[0:MAX_RUNS-1];
  integer run_record_count[0:MAX_RUNS-1];
  integer run_count;
  reg [15:0] write_addr[0:MAX_WRITES-1];
  reg [31:0] write_data[0:MAX_WRITES-1];
  reg [63:0] shift_data[0:MAX_SHIFTS-1];
  reg record_kind[0:MAX_RECORDS-1];
  integer record_interval[0:MAX_RECORDS-1];
  integer record_pattern[0:MAX_RECORDS-1];
  reg [63:0] record_expected[0:MAX_RECORDS-1];
  reg [63:0] record_actual[0:MAX_RECORDS-1];

  // Test state
  reg [8*32-1:0] test_name;
  reg [8*256-1:0] case_path;
  integer errors;
  integer apb_waits;
  reg strict_waits;
  integer done_count[0:PARTS-1];
  reg [3:0] done_result[0:PARTS-1];
  integer report_count[0:PARTS-1];
  reg [3:0] report_code[0:PARTS-1];
  reg [3:0] report_interval[0:PARTS-1];
  integer done_mark;
  integer report_mark;

  // Shift checker state
  integer check_part;
  integer check_base;
  integer check_total;
  integer check_index;
  reg check_stop;

  // Recovery watch state
  reg watch_active;
  integer watch_part;
  reg [63:0] watch_fall;
  reg [63:0] watch_last_scan;
  reg watch_reset_q;
  reg watch_reset_seen;

  // Run the 600 MHz clock and count cycles from time 0
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  initial cycle = 64'd0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  // Mark the reference cycle, one in four
  assign phase_ref = (cycle[1:0] == REF_PHASE);

  // Derive each domain's edges from the reference phase
  genvar gp;
  genvar gd;
  generate
    for (gp = 0; gp < PARTS; gp = gp + 1) begin : g_edge
      for (gd = 0; gd < DOMAINS; gd = gd + 1) begin : g_domain
        wire [1:0] phase = cycle[1:0] - REF_PHASE;
        wire [1:0] code = ratio_codes[2*(gp*DOMAINS+gd)+:2];
        assign domain_edge[gp*DOMAINS+gd] = (code == 2'd0) ? 1'b1 :
            (code == 2'd1) ? (phase[0] == 1'b0) : (phase == 2'd0);
      end
    end
  endgenerate

  // Keep the TAP in Test-Logic-Reset with tck running. One pulse comes
  // first, inside the resets, because in the RTL run a reset synchronizer
  // that starts at 0 gives the TCK flops no reset edge.
  initial begin
    tck = 1'b0;
    #200 tck = 1'b1;
    #200 tck = 1'b0;
    forever #(TCK_HALF_PERIOD_PS) tck = ~tck;
  end

  blh_lbist dut (
      .clk               (clk),
      .por_n             (por_n),
      .rst_n             (rst_n),
      .phase_ref         (phase_ref),
      .PSEL              (PSEL),
      .PENABLE           (PENABLE),
      .PWRITE            (PWRITE),
      .PADDR             (PADDR),
      .PWDATA            (PWDATA),
      .PSTRB             (PSTRB),
      .PPROT             (PPROT),
      .PRDATA            (PRDATA),
      .PREADY            (PREADY),
      .PSLVERR           (PSLVERR),
      .tck               (tck),
      .tms               (tms),
      .tdi               (tdi),
      .tdo               (tdo),
      .tdo_en            (tdo_en),
      .trst_n            (trst_n),
      .sm_test_req       (sm_test_req),
      .sm_abort          (sm_abort),
      .sm_done           (sm_done),
      .sm_result         (sm_result),
      .sm_fault_valid    (sm_fault_valid),
      .sm_fault_ready    (sm_fault_ready),
      .sm_fault_partition(sm_fault_partition),
      .sm_fault_code     (sm_fault_code),
      .sm_fault_interval (sm_fault_interval),
      .irq               (irq),
      .ate_in_valid      (ate_in_valid),
      .ate_in_ready      (ate_in_ready),
      .ate_in_data       (ate_in_data),
      .ate_out_valid     (ate_out_valid),
      .ate_out_ready     (ate_out_ready),
      .ate_out_data      (ate_out_data),
      .part_scan_in      (part_scan_in),
      .part_scan_out     (part_scan_out),
      .part_scan_en      (part_scan_en),
      .part_tp_en        (part_tp_en),
      .part_cg_en        (part_cg_en),
      .part_clamp        (part_clamp),
      .part_reset_req    (part_reset_req),
      .part_reset_done   (part_reset_done),
      .part_quiesce_req  (part_quiesce_req),
      .part_quiesce_ack  (part_quiesce_ack)
  );

  // Partitions
  generate
    for (gp = 0; gp < PARTS; gp = gp + 1) begin : g_part
      blh_gls_part #(
          .NUM_CHAINS (CHAINS),
          .MAX_LEN    (MAX_LEN),
          .NUM_DOMAINS(DOMAINS),
          .NUM_TP     (NUM_TP)
      ) u_part (
          .clk        (clk),
          .por_n      (por_n),
          .check_en   (part_check_en),
          .domain_edge(domain_edge[gp*DOMAINS+:DOMAINS]),
          .length     (part_lengths[7*gp+:7]),
          .scan_in    (part_scan_in[gp*CHAINS+:CHAINS]),
          .scan_out   (part_scan_out[gp*CHAINS+:CHAINS]),
          .scan_en    (part_scan_en[gp]),
          .tp_en      (part_tp_en[gp*NUM_TP+:NUM_TP]),
          .cg_en      (part_cg_en[gp*DOMAINS+:DOMAINS]),
          .clamp      (part_clamp[gp]),
          .reset_req  (part_reset_req[gp]),
          .reset_done (part_reset_done[gp]),
          .quiesce_req(part_quiesce_req[gp]),
          .quiesce_ack(part_quiesce_ack[gp]),
          .shift_pulse(shift_pulse[gp]),
          .in_service (in_service[gp]),
          .errors     (part_errors[32*gp+:32])
      );
    end
  endgenerate

  blh_gls_known_chk u_known_chk ();

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // Collect run ends and fault reports
  integer mp;
  always @(negedge clk) begin
    for (mp = 0; mp < PARTS; mp = mp + 1) begin
      if (part_check_en && sm_done[mp] === 1'b1) begin
        done_count[mp]  = done_count[mp] + 1;
        done_result[mp] = sm_result[4*mp+:4];
        $display("%0t partition %0d: sm_done, result %0d", $time, mp, sm_result[4*mp+:4]);
      end
    end
    if (part_check_en && sm_fault_valid === 1'b1 && sm_fault_ready) begin
      report_count[sm_fault_partition] = report_count[sm_fault_partition] + 1;
      report_code[sm_fault_partition] = sm_fault_code;
      report_interval[sm_fault_partition] = sm_fault_interval;
      $display("%0t fault report: partition %0d code %0d interval %0d", $time, sm_fault_partition,
               sm_fault_code, sm_fault_interval);
    end
  end

  // Compare scan_in at every shift pulse with the model's stream
  reg [63:0] seen_scan_in;
  always @(negedge clk) begin
    if (check_part >= 0 && !check_stop && shift_pulse[check_part] === 1'b1) begin
      seen_scan_in = part_scan_in[check_part*CHAINS+:CHAINS];
      if (check_index >= check_total) begin
        error_count();
        $display("%0t ERROR partition %0d: shift pulse %0d beyond the model's %0d", $time,
                 check_part, check_index, check_total);
      end else if (seen_scan_in !== shift_data[check_base+check_index]) begin
        error_count();
        $display("%0t ERROR partition %0d: shift %0d scan_in %h, model %h", $time, check_part,
                 check_index, seen_scan_in, shift_data[check_base+check_index]);
      end
      check_index = check_index + 1;
    end
  end

  // Follow a recovery: no domain clock on scan state, and reset_req only
  // after scan_en has been low for the largest pipeline depth
  always @(negedge clk) begin
    if (watch_active) begin
      if (part_scan_en[watch_part] !== 1'b0) watch_last_scan = cycle;
      if (part_reset_req[watch_part] === 1'b1 && !watch_reset_q) begin
        if (part_scan_en[watch_part] !== 1'b0 || cycle - watch_last_scan < 5 ||
            part_tp_en[watch_part*NUM_TP+:NUM_TP] !== 0) begin
          error_count();
          $display("%0t ERROR partition %0d: reset_req rose %0d cycles after scan_en in recovery",
                   $time, watch_part, cycle - watch_last_scan);
        end
        watch_reset_seen = 1'b1;
      end
      if (!watch_reset_seen && cycle >= watch_fall + 4 + REACH_STAGES &&
          part_cg_en[watch_part*DOMAINS+:DOMAINS] !== 0) begin
        error_count();
        $display("%0t ERROR partition %0d: cg_en %b before recovery raised reset_req", $time,
                 watch_part, part_cg_en[watch_part*DOMAINS+:DOMAINS]);
        watch_reset_seen = 1'b1;
      end
      watch_reset_q = (part_reset_req[watch_part] === 1'b1);
    end
  end

  // Check the frozen outputs from the freeze until the thaw, and that nothing
  // is offered while the core is in reset
  reg freeze_active;
  reg freeze_taken;
  reg freeze_rose;
  reg [63:0] freeze_rise;
  reg [PARTS-1:0] frozen_out_of_service;
  reg [PARTS-1:0] frozen_scan_en;
  reg [PARTS-1:0] frozen_clamp;
  reg [PARTS-1:0] frozen_reset_req;
  reg [PARTS-1:0] frozen_quiesce_req;
  reg [PARTS*NUM_TP-1:0] frozen_tp_en;
  integer fp;
  always @(negedge clk) begin
    if (freeze_active && cycle >= watch_fall + 4 + REACH_STAGES) begin
      if (!freeze_taken) begin
        frozen_scan_en = part_scan_en;
        frozen_tp_en = part_tp_en;
        frozen_clamp = part_clamp;
        frozen_reset_req = part_reset_req;
        frozen_quiesce_req = part_quiesce_req;
        frozen_out_of_service = part_clamp | (part_quiesce_req & part_quiesce_ack);
        freeze_taken = 1'b1;
        $display(
            "%0t freeze: out of service %b, scan_en %b, clamp %b, reset_req %b, quiesce_req %b",
            $time, frozen_out_of_service, frozen_scan_en, frozen_clamp, frozen_reset_req,
            frozen_quiesce_req);
        check_value("partitions out of service at the freeze", frozen_out_of_service,
                    1 << watch_part);
      end
      if (freeze_rose && cycle > freeze_rise + 5 + REACH_STAGES) begin
        freeze_active = 1'b0;
      end else begin
        for (fp = 0; fp < PARTS; fp = fp + 1) begin
          if (frozen_out_of_service[fp] && (part_scan_en[fp] !== frozen_scan_en[fp] ||
              part_tp_en[fp*NUM_TP+:NUM_TP] !== frozen_tp_en[fp*NUM_TP+:NUM_TP] ||
              part_clamp[fp] !== frozen_clamp[fp] || part_reset_req[fp] !== frozen_reset_req[fp] ||
              part_quiesce_req[fp] !== frozen_quiesce_req[fp] ||
              part_cg_en[fp*DOMAINS+:DOMAINS] !== 0)) begin
            error_count();
            $display(
                "%0t ERROR partition %0d frozen out of service, cycle %0d after rst_n fell: scan_en %b tp_en %h clamp %b reset_req %b quiesce_req %b cg_en %b",
                $time, fp, cycle - watch_fall, part_scan_en[fp], part_tp_en[fp*NUM_TP+:NUM_TP],
                part_clamp[fp], part_reset_req[fp], part_quiesce_req[fp],
                part_cg_en[fp*DOMAINS+:DOMAINS]);
          end
        end
        if (cycle >= watch_fall + 5 + REACH_STAGES &&
            (!freeze_rose || cycle <= freeze_rise + 1 + REACH_STAGES) &&
            {sm_done, sm_fault_valid, irq, ate_out_valid, ate_in_ready} !== 0) begin
          error_count();
          $display(
              "%0t ERROR cycle %0d after rst_n fell: sm_done %b sm_fault_valid %b irq %b ate_out_valid %b ate_in_ready %b",
              $time, cycle - watch_fall, sm_done, sm_fault_valid, irq, ate_out_valid, ate_in_ready);
        end
        // A transfer taken before the freeze may still complete in the
        // frozen cycles ahead of the internal reset, so PREADY is checked
        // from the reset cycle on.
        if (cycle >= watch_fall + 5 + REACH_STAGES && PSEL && PENABLE && PREADY !== 1'b0) begin
          error_count();
          $display("%0t ERROR PREADY %b %0d cycles after rst_n fell", $time, PREADY,
                   cycle - watch_fall);
        end
      end
    end
  end

  // Print every change at the checked partition's control ports with +TRACE
  reg trace_en;
  reg [15:0] trace_q;
  integer trace_part = 1;
  always @(check_part) if (check_part >= 0) trace_part = check_part;
  wire [15:0] trace_now = {
    part_scan_en[trace_part],
    part_clamp[trace_part],
    part_quiesce_req[trace_part],
    part_quiesce_ack[trace_part],
    part_reset_req[trace_part],
    part_reset_done[trace_part],
    part_cg_en[trace_part*DOMAINS+:DOMAINS],
    part_tp_en[trace_part*NUM_TP+:NUM_TP]
  };
  initial trace_en = $test$plusargs("TRACE");
  always @(negedge clk) begin
    if (trace_en && trace_now !== trace_q) begin
      $display("trace cycle %0d: scan_en %b clamp %b quiesce %b/%b reset %b/%b cg_en %b tp_en %h",
               cycle, trace_now[15], trace_now[14], trace_now[13], trace_now[12], trace_now[11],
               trace_now[10], trace_now[9:8], trace_now[7:0]);
    end
    trace_q = trace_now;
  end

  // Stop a test that hangs
  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    error_count();
    $display("FAIL %0s: watchdog expired after %0d cycles", test_name, cycle);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task error_count;
    begin
      errors = errors + 1;
    end
  endtask

  task wait_cycles(input integer count);
    integer i;
    begin
      for (i = 0; i < count; i = i + 1) @(negedge clk);
    end
  endtask

  task check_value(input [8*40-1:0] what, input [63:0] actual, input [63:0] expected);
    begin
      if (actual !== expected) begin
        error_count();
        $display("%0t ERROR %0s: %h, expected %h", $time, what, actual, expected);
      end
    end
  endtask

  function [15:0] window(input integer partition, input [7:0] offset);
    window = WINDOW_BASE + 16'h100 * partition + offset;
  endfunction

  // Read the case file written by the case generator
  task load_cases;
    integer fd;
    integer code;
    integer writes;
    integer shifts;
    integer records;
    integer r;
    integer i;
    integer depth;
    integer kind;
    reg [8*16-1:0] token;
    reg [8*16-1:0] name;
    reg [8*256-1:0] line;
    begin
      fd = $fopen(case_path, "r");
      if (fd == 0) begin
        $display("FAIL %0s: cannot read the case file %0s", test_name, case_path);
        $finish;
      end
      run_count = 0;
      writes = 0;
      shifts = 0;
      records = 0;
      token = "";
      while (token != "end") begin
        code = $fscanf(fd, "%s", token);
        if (code != 1) begin
          $display("FAIL %0s: case file %0s ends without its end line", test_name, case_path);
          $finish;
        end
        if (token == "#") begin
          code = $fgets(line, fd);
        end else if (token == "run") begin
          r = run_count;
          code = $fscanf(
              fd,
              "%s %d %d %d %d %d %d %d %d %h %d %d %d",
              name,
              run_part[r],
              run_intervals[r],
              run_length[r],
              run_divider[r],
              run_ratio0[r],
              run_ratio1[r],
              depth,
              run_result[r],
              run_bitmap[r],
              run_write_count[r],
              run_shift_count[r],
              run_record_count[r]
          );
          if (code != 13 || depth != 0 || r >= MAX_RUNS) begin
            $display("FAIL %0s: case file run %0d is not usable (fields %0d, depth %0d)",
                     test_name, r, code, depth);
            $finish;
          end
          run_name[r] = name;
          run_write_base[r] = writes;
          run_shift_base[r] = shifts;
          run_record_base[r] = records;
          run_count = run_count + 1;
          for (i = 0; i < run_write_count[r]; i = i + 1) begin
            code = $fscanf(fd, " w %h %h", write_addr[writes], write_data[writes]);
            if (code != 2) $display("FAIL case file: write %0d of run %0d", i, r);
            writes = writes + 1;
          end
          for (i = 0; i < run_shift_count[r]; i = i + 1) begin
            code = $fscanf(fd, " s %h", shift_data[shifts]);
            if (code != 1) $display("FAIL case file: shift %0d of run %0d", i, r);
            shifts = shifts + 1;
          end
          for (i = 0; i < run_record_count[r]; i = i + 1) begin
            code = $fscanf(
                fd,
                " f %d %d %d %h %h",
                kind,
                record_interval[records],
                record_pattern[records],
                record_expected[records],
                record_actual[records]
            );
            if (code != 5) $display("FAIL case file: record %0d of run %0d", i, r);
            record_kind[records] = kind[0];
            records = records + 1;
          end
          $display(
              "case %0s: partition %0d, %0d intervals, length %0d, %0d writes, %0d shifts, expect result %0d bitmap %h",
              name, run_part[r], run_intervals[r], run_length[r], run_write_count[r],
              run_shift_count[r], run_result[r], run_bitmap[r]);
        end else if (token != "end") begin
          $display("FAIL %0s: case file line starts with %0s", test_name, token);
          $finish;
        end
      end
      $fclose(fd);
    end
  endtask

  function integer find_run(input [8*16-1:0] name);
    integer r;
    begin
      find_run = -1;
      for (r = 0; r < run_count; r = r + 1) if (run_name[r] == name) find_run = r;
    end
  endfunction

  task need_run(input [8*16-1:0] name, output integer r);
    begin
      r = find_run(name);
      if (r < 0) begin
        $display("FAIL %0s: no run %0s in the case file", test_name, name);
        $finish;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  // Run one transfer; inputs change at the falling edge
  task apb_transfer(input write, input [15:0] addr, input [31:0] wdata, input [3:0] strb,
                    input at_once, output [31:0] rdata, output error);
    integer expected;
    begin
      if (!at_once) @(negedge clk);
      PSEL = 1'b1;
      PENABLE = 1'b0;
      PWRITE = write;
      PADDR = addr;
      PWDATA = write ? wdata : 32'h0;
      PSTRB = write ? strb : 4'h0;
      @(negedge clk);
      PENABLE = 1'b1;
      #1;
      apb_waits = 0;
      while (PREADY !== 1'b1 && apb_waits < 20000) begin
        @(negedge clk);
        #1;
        apb_waits = apb_waits + 1;
      end
      if (PREADY !== 1'b1) begin
        error_count();
        $display("%0t ERROR APB %h: no PREADY in %0d cycles", $time, addr, apb_waits);
      end
      rdata = PRDATA;
      error = PSLVERR;
      expected = write ? 1 : 2;
      if (apb_waits < expected || (strict_waits && apb_waits != expected)) begin
        error_count();
        $display("%0t ERROR APB %s %h: %0d wait states, expected %0d", $time,
                 write ? "write" : "read", addr, apb_waits, expected);
      end
      @(negedge clk);
      PSEL = 1'b0;
      PENABLE = 1'b0;
    end
  endtask

  task apb_write(input [15:0] addr, input [31:0] data, input expect_error, input [3:0] strb);
    reg [31:0] rdata;
    reg error;
    begin
      apb_transfer(1'b1, addr, data, strb, 1'b0, rdata, error);
      if (error !== expect_error) begin
        error_count();
        $display("%0t ERROR APB write %h = %h: PSLVERR %b, expected %b", $time, addr, data, error,
                 expect_error);
      end
    end
  endtask

  task apb_read(input [15:0] addr, output [31:0] data, input expect_error);
    reg error;
    begin
      apb_transfer(1'b0, addr, 32'h0, 4'h0, 1'b0, data, error);
      if (error !== expect_error) begin
        error_count();
        $display("%0t ERROR APB read %h: PSLVERR %b, expected %b", $time, addr, error,
                 expect_error);
      end
    end
  endtask

  task apb_read_check(input [15:0] addr, input [31:0] expected, input [31:0] mask,
                      input [8*40-1:0] what);
    reg [31:0] data;
    begin
      apb_read(addr, data, 1'b0);
      if ((data & mask) !== (expected & mask)) begin
        error_count();
        $display("%0t ERROR APB read %h (%0s): %h, expected %h under mask %h", $time, addr, what,
                 data, expected, mask);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------

  task power_on;
    integer p;
    begin
      errors = 0;
      strict_waits = 1'b1;
      check_part = -1;
      check_stop = 1'b0;
      watch_active = 1'b0;
      freeze_active = 1'b0;
      part_check_en = 1'b0;
      ratio_codes = 0;
      part_lengths = 0;
      for (p = 0; p < PARTS; p = p + 1) begin
        done_count[p] = 0;
        report_count[p] = 0;
        part_lengths[7*p+:7] = 7'd4;
      end

      // Drive every input known and hold the resets from time 0
      PSEL = 1'b0;
      PENABLE = 1'b0;
      PWRITE = 1'b0;
      PADDR = 16'h0;
      PWDATA = 32'h0;
      PSTRB = 4'h0;
      PPROT = 3'h0;
      tms = 1'b1;
      tdi = 1'b0;
      sm_test_req = 0;
      sm_abort = 0;
      sm_fault_ready = 1'b1;
      ate_in_valid = 0;
      ate_in_data = 0;
      ate_out_ready = 0;
`ifdef VERILATOR
      // Give the resets a falling edge, because a two-state simulator starts
      // them at random values and an asynchronous flop needs the edge
      por_n  = 1'b1;
      rst_n  = 1'b1;
      trst_n = 1'b1;
      #1;
`endif
      por_n  = 1'b0;
      rst_n  = 1'b0;
      trst_n = 1'b0;

      // Release the resets in order
      wait_cycles(10);
      por_n = 1'b1;
      wait_cycles(3);
      rst_n  = 1'b1;
      trst_n = 1'b1;
      wait_cycles(12);
      part_check_en = 1'b1;
      $display("%0t resets released at cycle %0d", $time, cycle);
    end
  endtask

  // Budget, costs and priorities for a quiet start
  task program_globals(input [31:0] budget);
    integer p;
    begin
      apb_write(REG_BUDGET, budget, 1'b0, 4'hF);
      for (p = 0; p < PARTS; p = p + 1) begin
        apb_write(REG_PART_COST + 4 * p, 32'h100 | (2 + p % 3), 1'b0, 4'hF);
      end
    end
  endtask

  // Write a run's configuration, table and CRC, then read them back
  task program_run(input integer r);
    integer i;
    begin
      $display("%0t program run %0s", $time, run_name[r]);
      for (i = 0; i < run_write_count[r]; i = i + 1) begin
        apb_write(write_addr[run_write_base[r]+i], write_data[run_write_base[r]+i], 1'b0, 4'hF);
      end
      for (i = 0; i < run_write_count[r]; i = i + 1) begin
        apb_read_check(write_addr[run_write_base[r]+i], write_data[run_write_base[r]+i],
                       32'hFFFF_FFFF, "register or table word read back");
      end
    end
  endtask

  // Set the partition model up for a run and start the shift checker
  task arm(input integer r);
    integer p;
    begin
      p = run_part[r];
      part_lengths[7*p+:7] = run_length[r];
      ratio_codes[2*(p*DOMAINS)+:2] = run_ratio0[r];
      ratio_codes[2*(p*DOMAINS+1)+:2] = run_ratio1[r];
      check_part = p;
      check_base = run_shift_base[r];
      check_total = run_shift_count[r];
      check_index = 0;
      check_stop = 1'b0;
      done_mark = done_count[p];
      report_mark = report_count[p];
    end
  endtask

  task sm_request(input integer p);
    begin
      @(negedge clk);
      sm_test_req[p] = 1'b1;
      @(negedge clk);
      sm_test_req[p] = 1'b0;
    end
  endtask

  // The waits look 1 ps after the falling edge, once the monitors have run,
  // so that the gate-level and RTL runs keep the same cycle
  task wait_done(input integer p, input integer limit, output seen);
    integer count;
    begin
      count = 0;
      while (done_count[p] == done_mark && count < limit) begin
        @(negedge clk);
        #1;
        count = count + 1;
      end
      seen = (done_count[p] != done_mark);
      if (!seen) begin
        error_count();
        $display("%0t ERROR partition %0d: no sm_done within %0d cycles", $time, p, limit);
      end
    end
  endtask

  task wait_released(input integer p, input integer limit);
    integer count;
    begin
      count = 0;
      while (!(in_service[p] && part_quiesce_req[p] === 1'b0 && part_quiesce_ack[p] === 1'b0 &&
               part_clamp[p] === 1'b0 && part_reset_req[p] === 1'b0) && count < limit) begin
        @(negedge clk);
        count = count + 1;
      end
      if (count >= limit) begin
        error_count();
        $display("%0t ERROR partition %0d: not back in service within %0d cycles", $time, p, limit);
      end
    end
  endtask

  task wait_report(input integer p, input integer limit, output seen);
    integer count;
    begin
      count = 0;
      while (report_count[p] == report_mark && count < limit) begin
        @(negedge clk);
        #1;
        count = count + 1;
      end
      seen = (report_count[p] != report_mark);
    end
  endtask

  function integer lowest_fail(input [15:0] bitmap);
    integer k;
    begin
      lowest_fail = 0;
      for (k = 15; k >= 0; k = k - 1) if (bitmap[k]) lowest_fail = k;
    end
  endfunction

  // Read the fail log and compare it with the model's records
  task check_fail_log(input integer r);
    reg [31:0] info;
    reg [31:0] exp_lo;
    reg [31:0] exp_hi;
    reg [31:0] act_lo;
    reg [31:0] act_hi;
    integer count;
    integer index;
    reg more;
    begin
      count = 0;
      more  = 1'b1;
      while (more && count <= 16) begin
        apb_read(REG_FAILLOG_INFO, info, 1'b0);
        if (info[31] !== 1'b1) begin
          more = 1'b0;
        end else begin
          apb_read(REG_FAILLOG_EXP_LO, exp_lo, 1'b0);
          apb_read(REG_FAILLOG_EXP_HI, exp_hi, 1'b0);
          apb_read(REG_FAILLOG_ACT_LO, act_lo, 1'b0);
          apb_read(REG_FAILLOG_ACT_HI, act_hi, 1'b0);
          $display("%0t fail log record %0d: info %h expected %h actual %h", $time, count, info, {
                   exp_hi, exp_lo}, {act_hi, act_lo});
          if (count >= run_record_count[r]) begin
            error_count();
            $display("%0t ERROR fail log record %0d beyond the model's %0d", $time, count,
                     run_record_count[r]);
          end else begin
            index = run_record_base[r] + count;
            check_value("fail log kind", info[30], record_kind[index]);
            check_value("fail log partition", info[27:24], run_part[r]);
            check_value("fail log interval", info[19:16], record_interval[index]);
            check_value("fail log pattern", info[11:0],
                        record_kind[index] ? record_pattern[index] : 0);
            check_value("fail log expected signature", {exp_hi, exp_lo}, record_expected[index]);
            check_value("fail log actual signature", {act_hi, act_lo}, record_actual[index]);
          end
          apb_write(REG_FAILLOG_POP, 32'h1, 1'b0, 4'hF);
          count = count + 1;
        end
      end
      check_value("fail log records", count, run_record_count[r]);
    end
  endtask

  // Check RESULT, the fault report and the fail log of a finished run
  task check_outcome(input integer r);
    reg [31:0] word;
    reg seen;
    integer p;
    begin
      p = run_part[r];
      apb_read(window(p, WIN_RESULT), word, 1'b0);
      check_value("RESULT.result", word[3:0], run_result[r]);
      check_value("RESULT.bitmap", word[31:16], run_bitmap[r]);
      check_value("RESULT.diag_overflow", word[4], 0);
      wait_report(p, (run_result[r] == RESULT_PASS) ? 200 : 4000, seen);
      if (run_result[r] == RESULT_PASS && seen) begin
        error_count();
        $display("%0t ERROR partition %0d: fault report code %0d after a PASS", $time, p,
                 report_code[p]);
      end
      if (run_result[r] != RESULT_PASS) begin
        if (!seen) begin
          error_count();
          $display("%0t ERROR partition %0d: no fault report for result %0d", $time, p,
                   run_result[r]);
        end else begin
          check_value("fault report code", report_code[p], run_result[r]);
          check_value("fault report interval", report_interval[p], lowest_fail(run_bitmap[r]));
        end
      end
      check_fail_log(r);
    end
  endtask

  // Start a programmed run and check it to the end
  task run_and_check(input integer r, input from_software);
    reg seen;
    integer p;
    begin
      p = run_part[r];
      arm(r);
      $display("%0t start run %0s on partition %0d from %0s", $time, run_name[r], p,
               from_software ? "software" : "the safety manager");
      if (from_software) apb_write(REG_CMD_START, 32'h1 << p, 1'b0, 4'hF);
      else sm_request(p);
      wait_done(p, 200000, seen);
      if (seen) begin
        check_value("sm_result", done_result[p], run_result[r]);
        wait_released(p, 4000);
        check_value("shift pulses", check_index, check_total);
      end
      check_part = -1;
      check_outcome(r);
      $display("%0t run %0s checked, %0d errors so far", $time, run_name[r], errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // One generic partition end to end
  task test_bist_e2e;
    integer r;
    integer p;
    reg [31:0] word;
    begin
      need_run("e2e_pass", r);
      p = run_part[r];

      // Check the identification registers
      apb_read_check(REG_ID, 32'h424C_0100, 32'hFFFF_FFFF, "ID");
      apb_read_check(REG_BUILD, {4'h0, 8'd8, 4'd2, 8'd64, 8'd4}, 32'hFFFF_FFFF, "BUILD");
      apb_read_check(REG_CHAINS, CHAINS, 32'hFFFF_FFFF, "CHAINS");
      apb_read_check(window(p, WIN_RESULT), 32'h0F, 32'hFFFF_FFFF, "RESULT after reset");
      program_globals(100);
      apb_write(REG_IRQ_ENABLE, 32'h1, 1'b0, 4'hF);

      // Check the APB error responses
      apb_write(REG_ID, 32'h1234_5678, 1'b1, 4'hF);
      apb_read(16'h000C, word, 1'b1);
      apb_write(TABLE_BASE + 16'h200 * p + 16'h14, 32'h0, 1'b1, 4'hF);
      apb_write(TABLE_BASE + 16'h200 * p, 32'h0, 1'b1, 4'h3);
      apb_read_check(REG_ID, 32'h424C_0100, 32'hFFFF_FFFF, "ID after a refused write");

      // Configure and run from the safety manager
      program_run(r);
      run_and_check(r, 1'b0);

      // Check the done interrupt and its W1C clear
      apb_read_check(REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.done");
      check_value("irq with IRQ_STATUS.done enabled", irq, 1);
      apb_write(REG_IRQ_STATUS, 32'h1, 1'b0, 4'hF);
      apb_read_check(REG_IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS.done after W1C");
      wait_cycles(2);
      check_value("irq after W1C clear", irq, 0);

      // Run the same table again from software
      apb_read_check(REG_RUNNING, 32'h0, 32'hFFFF_FFFF, "RUNNING");
      run_and_check(r, 1'b1);

      // Fail one interval through its golden and check the logged signatures
      need_run("e2e_fail", r);
      program_run(r);
      run_and_check(r, 1'b0);
    end
  endtask

  // Make IRQ_STATUS.done and irq high with a cancelled request
  task raise_irq(input integer p);
    reg seen;
    begin
      apb_write(REG_IRQ_ENABLE, 32'h1F, 1'b0, 4'hF);
      apb_write(REG_UPDATE_MASK, 32'h1 << p, 1'b0, 4'hF);
      done_mark = done_count[p];
      apb_write(REG_CMD_START, 32'h1 << p, 1'b0, 4'hF);
      apb_write(REG_CMD_ABORT, 32'h1 << p, 1'b0, 4'hF);
      wait_done(p, 2000, seen);
      apb_write(REG_UPDATE_MASK, 32'h0, 1'b0, 4'hF);
      wait_cycles(4);
      check_value("irq before the reset", irq, 1);
    end
  endtask

  // Check the registers that a warm reset returns to their reset values
  task check_reset_values(input [PARTS-1:0] recovered);
    integer p;
    begin
      apb_read_check(REG_LOCK, 0, 32'h1, "LOCK");
      apb_read_check(REG_BUDGET, 32'hFFFF, 32'hFFFF_FFFF, "BUDGET");
      apb_read_check(REG_HOLD_LIMIT, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "HOLD_LIMIT");
      apb_read_check(REG_TIMER_PERIOD, 0, 32'hFFFF_FFFF, "TIMER_PERIOD");
      apb_read_check(REG_KEYON_MASK, 0, 32'hFFFF_FFFF, "KEYON_MASK");
      apb_read_check(REG_PERIODIC_MASK, 0, 32'hFFFF_FFFF, "PERIODIC_MASK");
      apb_read_check(REG_UPDATE_MASK, 0, 32'hFFFF_FFFF, "UPDATE_MASK");
      apb_read_check(REG_QUIESCE_TIMEOUT, 32'hFFFF, 32'hFFFF_FFFF, "QUIESCE_TIMEOUT");
      apb_read_check(REG_RESET_TIMEOUT, 32'hFFFF, 32'hFFFF_FFFF, "RESET_TIMEOUT");
      apb_read_check(REG_LOG_STALL_LIMIT, 32'h0100, 32'hFFFF_FFFF, "LOG_STALL_LIMIT");
      apb_read_check(REG_RERUN_LIMIT, 32'hFF_FFFF, 32'hFFFF_FFFF, "RERUN_LIMIT");
      apb_read_check(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, "IRQ_ENABLE");
      apb_read_check(REG_IRQ_STATUS, (recovered != 0) ? 32'h1 : 32'h0,
                     (recovered != 0) ? 32'h1D : 32'h1F, "IRQ_STATUS");
      apb_read_check(REG_PENDING, 0, 32'hFFFF_FFFF, "PENDING");
      apb_read_check(REG_RUNNING, 0, 32'hFFFF_FFFF, "RUNNING");
      apb_read_check(REG_HELD, 0, 32'hFFFF_FFFF, "HELD");
      apb_read_check(REG_COUNTED, 32'hFFFF_0000, 32'hFFFF_FFFF, "COUNTED");
      apb_read_check(REG_OUT_OF_SERVICE, 0, 32'hFFFF_FFFF, "OUT_OF_SERVICE");
      apb_read_check(REG_FAULTED, 0, 32'hFFFF_FFFF, "FAULTED");
      apb_read_check(REG_FAILLOG_STATUS, 0, 32'hFFFF_FFFF, "FAILLOG_STATUS");
      apb_read_check(REG_FAILLOG_INFO, 0, 32'h8000_0000, "FAILLOG_INFO");
      apb_read_check(REG_ATE_OWNER, 0, 32'hFFFF_FFFF, "ATE_OWNER");
      for (p = 0; p < PARTS; p = p + 1) begin
        apb_read_check(REG_PART_COST + 4 * p, 0, 32'hFFFF_FFFF, "PART_COST");
        apb_read_check(window(p, 8'h00), 0, 32'hFFFF_FFFF, "RUN_CTRL");
        apb_read_check(window(p, 8'h04), 32'h11, 32'hFFFF_FFFF, "TIMING");
        apb_read_check(window(p, 8'h08), 32'h9, 32'hFFFF_FFFF, "CAPTURE");
        apb_read_check(window(p, 8'h0C), 32'h10, 32'hFFFF_FFFF, "STAGGER");
        apb_read_check(window(p, 8'h10), 0, 32'hFFFF_FFFF, "RATIO");
        apb_read_check(window(p, 8'h14), 0, 32'hFFFF_FFFF, "ATE");
        apb_read_check(window(p, 8'h18), 0, 32'hFFFF_FFFF, "EXPECTED_CRC");
        apb_read_check(window(p, WIN_RESULT), recovered[p] ? RESULT_RECOVERED : 32'h0F,
                       32'hFFFF_FFFF, "RESULT");
        apb_read_check(window(p, 8'h40), 0, 32'hFFFF_FFFF, "CHAIN_MASK 0");
        apb_read_check(window(p, 8'h44), 0, 32'hFFFF_FFFF, "CHAIN_MASK 1");
        apb_read_check(window(p, 8'h60), 0, 32'hFFFF_FFFF, "WEIGHT");
      end
    end
  endtask

  // rst_n low for a single cycle in mid-shift
  task test_reset_warm_short;
    integer r;
    integer p;
    integer count;
    reg [31:0] rdata;
    reg [63:0] setup_cycle;
    reg error;
    reg seen;
    begin
      need_run("warm_cut", r);
      p = run_part[r];
      strict_waits = 1'b0;
      program_globals(200);
      raise_irq(PARTS - 1);

      // Start the long run and wait until it is well into its first interval
      program_run(r);
      arm(r);
      $display("%0t start run %0s on partition %0d", $time, run_name[r], p);
      sm_request(p);
      count = 0;
      while (check_index < 40 && count < 100000) begin
        @(negedge clk);
        #1;
        count = count + 1;
      end
      check_value("shift pulses before the warm reset", check_index >= 40, 1);

      // Pulse rst_n for one cycle
      check_stop = 1'b1;
      done_mark = done_count[p];
      report_mark = report_count[p];
      watch_part = p;
      watch_fall = cycle;
      watch_last_scan = cycle;
      watch_reset_q = (part_reset_req[p] === 1'b1);
      watch_reset_seen = watch_reset_q;
      watch_active = 1'b1;
      freeze_taken = 1'b0;
      freeze_rose = 1'b0;
      freeze_active = 1'b1;
      $display("%0t rst_n asserted after %0d shift pulses", $time, check_index);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      freeze_rise = cycle;
      freeze_rose = 1'b1;

      // Read in the first cycle after the reset ends. Its setup phase comes
      // before the freeze, so it completes with its normal waits ahead of the
      // internal reset and returns the budget written before it (interface
      // specification, Register access).
      apb_transfer(1'b0, REG_BUDGET, 32'h0, 4'h0, 1'b1, rdata, error);
      $display(
          "%0t APB read in the first cycle after the one-cycle rst_n: %0d wait states, data %h",
          $time, apb_waits, rdata);
      check_value("APB first read after a one-cycle rst_n", rdata, 32'd200);
      check_value("APB first read PSLVERR", error, 0);
      check_value("APB first read wait states", apb_waits, 2);

      // Read again at once, set up while the guard is frozen. The register
      // file takes it as the guard thaws and answers two cycles later. The
      // internal reset lasts one cycle or two, the slices leave it two cycles
      // after the central units and thaw four cycles after that, and every
      // step comes REACH_STAGES cycles later than with none (Warm reset), so
      // PREADY comes 9 + REACH_STAGES or 10 + REACH_STAGES cycles after the
      // setup cycle.
      setup_cycle = cycle;
      apb_transfer(1'b0, REG_BUDGET, 32'h0, 4'h0, 1'b1, rdata, error);
      $display("%0t APB read set up %0d cycles after rst_n fell: %0d wait states, data %h", $time,
               setup_cycle - watch_fall, apb_waits, rdata);
      check_value("APB read setup cycle after rst_n fell", setup_cycle - watch_fall, 5);
      check_value("APB read after the thaw", rdata, 32'hFFFF);
      check_value("APB read after the thaw PSLVERR", error, 0);
      if (apb_waits < 8 + REACH_STAGES || apb_waits > 9 + REACH_STAGES) begin
        error_count();
        $display("%0t ERROR APB read after the thaw: %0d wait states, expected %0d or %0d", $time,
                 apb_waits, 8 + REACH_STAGES, 9 + REACH_STAGES);
      end

      // Follow the recovery to RECOVERED and its fault report
      wait_done(p, 100000, seen);
      if (seen) begin
        check_value("result after the warm reset", done_result[p], RESULT_RECOVERED);
        wait_released(p, 20000);
      end
      watch_active = 1'b0;
      check_part   = -1;
      wait_report(p, 4000, seen);
      if (!seen) begin
        error_count();
        $display("%0t ERROR partition %0d: no fault report for the recovery", $time, p);
      end else begin
        check_value("recovery fault code", report_code[p], RESULT_RECOVERED);
        check_value("recovery fault interval", report_interval[p], 0);
      end
      $display("%0t partition %0d recovered", $time, p);
      check_reset_values(1 << p);

      // Run the partition again
      program_globals(200);
      need_run("warm_after", r);
      program_run(r);
      run_and_check(r, 1'b0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  integer part_error_total;
  integer q;
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bist_e2e";
    if (!$value$plusargs("CASE=%s", case_path)) case_path = "dv/tests/cases/blh_gls_small.txt";
    $display("gls test %0s, small build, cases from %0s", test_name, case_path);
    power_on();
    load_cases();
    if (test_name == "bist_e2e") begin
      test_bist_e2e();
    end else if (test_name == "reset_warm_short") begin
      test_reset_warm_short();
    end else begin
      error_count();
      $display("ERROR no test named %0s", test_name);
    end
    wait_cycles(20);

    // Sum the partition checkers and report the verdict
    part_error_total = 0;
    for (q = 0; q < PARTS; q = q + 1) part_error_total = part_error_total + part_errors[32*q+:32];
    if (errors == 0 && part_error_total == 0 && u_known_chk.errors == 0) begin
      $display("PASS %0s (small build, %0d cycles)", test_name, cycle);
    end else begin
      $display(
          "FAIL %0s (small build): %0d errors, %0d partition checker errors, %0d cycles with an unknown control output",
          test_name, errors, part_error_total, u_known_chk.errors);
    end
    $finish;
  end

endmodule
