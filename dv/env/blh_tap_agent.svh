// TAP agent

class blh_tap_agent;
  localparam int unsigned IR_W = 4;
  localparam int unsigned REGACC_W = 50;
  localparam int unsigned STATUS_W = 4;
  localparam bit [3:0] IR_IDCODE = 4'b0001;
  localparam bit [3:0] IR_REGACC = 4'b1000;
  localparam bit [3:0] IR_BYPASS = 4'b1111;

  virtual blh_tap_if vif;
  bit [3:0] current_ir;
  int unsigned poll_limit = 64;
  // Idle tck cycles before a status capture, enough for the handshake to
  // return in one poll
  int unsigned poll_idle = 6;
  event update_done;

  function new(virtual blh_tap_if vif);
    this.vif = vif;
  endfunction

  task init();
    vif.tck_run = 1'b0;
    vif.agent_tms = 1'b1;
    vif.agent_tdi = 1'b0;
    vif.agent_trst_n = 1'b0;
    vif.remote = 1'b0;
    vif.remote_tck = 1'b0;
    vif.remote_tms = 1'b1;
    vif.remote_tdi = 1'b0;
    vif.remote_trst_n = 1'b1;
  endtask

  // Drive tck from the agent with random stops while low, as a software
  // adapter does, instead of the free-running 50 MHz clock
  bit stop_tck;

  // Take one tck cycle with tms and tdi set before the rising edge; return tdo
  task clock(bit tms, bit tdi, output bit tdo);
    if (stop_tck) begin
      vif.remote = 1'b1;
      vif.remote_trst_n = vif.agent_trst_n;
      vif.remote_tck = 1'b0;
      vif.remote_tms = tms;
      vif.remote_tdi = tdi;
      #10ns;
      if ($urandom % 4 == 0) #(($urandom % 200) * 1ns);
      tdo = vif.tdo;
      vif.remote_tck = 1'b1;
      #10ns;
      if ($urandom % 8 == 0) #(($urandom % 200) * 1ns);
      vif.remote_tck = 1'b0;
      vif.remote = 1'b0;
      return;
    end
    @(negedge vif.tck);
    vif.agent_tms = tms;
    vif.agent_tdi = tdi;
    @(posedge vif.tck);
    tdo = vif.tdo;
  endtask

  task clock_tms(bit tms);
    bit tdo;
    clock(tms, 1'b0, tdo);
  endtask

  // Pulse trst_n, then go to Run-Test/Idle through Test-Logic-Reset
  task reset();
    vif.agent_trst_n = 1'b0;
    vif.tck_run = 1'b1;
    repeat (2) @(posedge vif.tck);
    vif.agent_trst_n = 1'b1;
    repeat (5) clock_tms(1);
    clock_tms(0);
    current_ir = IR_IDCODE;
  endtask

  // Stop tck after a few idle cycles
  task idle(int unsigned cycles = 2);
    repeat (cycles) clock_tms(0);
  endtask

  task stop();
    idle(1);
    vif.tck_run = 1'b0;
  endtask

  // Shift n bits from Shift-xR, least significant first, ending in Run-Test/Idle
  protected task shift(int unsigned width, bit [63:0] data_in, output bit [63:0] data_out);
    bit tdo;
    data_out = '0;
    for (int unsigned i = 0; i < width; i++) begin
      clock(i == width - 1, data_in[i], tdo);
      data_out[i] = tdo;
    end
    clock_tms(1);
    clock_tms(0);
  endtask

  task ir_scan(bit [3:0] ir, output bit [3:0] captured);
    bit [63:0] out;
    vif.tck_run = 1'b1;
    clock_tms(1);
    clock_tms(1);
    clock_tms(0);
    clock_tms(0);
    shift(IR_W, 64'(ir), out);
    captured   = out[3:0];
    current_ir = ir;
  endtask

  task dr_scan(int unsigned width, bit [63:0] data_in, output bit [63:0] data_out);
    vif.tck_run = 1'b1;
    clock_tms(1);
    clock_tms(0);
    clock_tms(0);
    shift(width, data_in, data_out);
  endtask

  task read_idcode(output bit [31:0] idcode);
    bit [ 3:0] captured;
    bit [63:0] out;
    ir_scan(IR_IDCODE, captured);
    if (captured != 4'b0001)
      blh_top_log::error($sformatf("IR captured %b, expected 0001", captured));
    dr_scan(32, 0, out);
    idcode = out[31:0];
  endtask

  // Send one REGACC operation and wait for its status
  task regacc(bit [1:0] op, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
              output bit error, output bit core_in_reset);
    bit [3:0] captured;
    bit [63:0] request;
    bit [63:0] status;
    int unsigned polls;
    if (current_ir != IR_REGACC) ir_scan(IR_REGACC, captured);
    request = '0;
    request[1:0] = op;
    request[17:2] = addr;
    request[49:18] = wdata;
    dr_scan(REGACC_W, request, status);
    ->update_done;
    polls = 0;

    // A write needs only the status bits. The shorter scan leaves zeros, an
    // operation of none, in the op field at its update.
    do begin
      idle(poll_idle);
      dr_scan((op == 2'd1) ? REGACC_W : STATUS_W, 0, status);
      polls++;
    end while ((status[3] || !status[0]) && polls < poll_limit);
    if (polls >= poll_limit) begin
      blh_top_log::error($sformatf(
                         "TAP access %h: status %h after %0d polls", addr, status[3:0], polls));
    end
    blh_top_log::info($sformatf(
                      "TAP REGACC op %0d address %h: status %h data %h after %0d polls",
                      op,
                      addr,
                      status[17:0],
                      status[49:18],
                      polls
                      ));
    error = status[1];
    core_in_reset = status[2];
    rdata = status[49:18];
  endtask

  task write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0);
    bit [31:0] rdata;
    bit error;
    bit core_in_reset;
    regacc(2'd2, addr, data, rdata, error, core_in_reset);
    if (error != expect_error) begin
      blh_top_log::error(
          $sformatf("TAP write %h = %h: error %0b, expected %0b", addr, data, error, expect_error));
    end
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit error;
    bit core_in_reset;
    regacc(2'd1, addr, 0, data, error, core_in_reset);
    if (error != expect_error) begin
      blh_top_log::error($sformatf("TAP read %h: error %0b, expected %0b", addr, error, expect_error
                         ));
    end
  endtask

  // TAP controller state after a rising tck edge with tms
  static function int unsigned next_state(int unsigned state, bit tms);
    // States: 0 TLR, 1 RTI, 2 SelDR, 3 CapDR, 4 ShDR, 5 Ex1DR, 6 PauDR, 7 Ex2DR, 8 UpdDR,
    // 9 SelIR, 10 CapIR, 11 ShIR, 12 Ex1IR, 13 PauIR, 14 Ex2IR, 15 UpdIR
    int unsigned on_one [16] = '{0, 2, 9, 5, 5, 8, 7, 8, 2, 0, 12, 12, 15, 14, 15, 2};
    int unsigned on_zero[16] = '{1, 1, 3, 4, 4, 6, 6, 4, 1, 10, 11, 11, 13, 13, 11, 1};
    return tms ? on_one[state] : on_zero[state];
  endfunction

  // Follow the pins and print every scan when trace is set
  bit trace;
  protected int unsigned trace_state;
  protected bit trace_tck;
  protected string trace_in;
  protected string trace_out;

  protected function void follow(bit tck, bit tms, bit tdi, bit tdo, bit trst_n);
    if (!trst_n) trace_state = 0;
    if (tck && !trace_tck && trst_n) begin
      if (trace_state == 4 || trace_state == 11) begin
        trace_in  = {(tdi ? "1" : "0"), trace_in};
        trace_out = {(tdo ? "1" : "0"), trace_out};
      end
      trace_state = next_state(trace_state, tms);
      if (trace_state == 8 || trace_state == 15) begin
        $display("%t TAP %s scan of %0d bits: in %s out %s", $realtime,
                 trace_state == 8 ? "DR" : "IR", trace_in.len(), trace_in, trace_out);
      end
      if (trace_state == 3 || trace_state == 10) begin
        trace_in  = "";
        trace_out = "";
      end
    end
    trace_tck = tck;
  endfunction

  // Serve OpenOCD's remote_bitbang commands until it quits
  task serve_remote(int unsigned max_commands, output int unsigned commands, output bit quit);
    int status;
    int tck;
    int tms;
    int tdi;
    int trst_n;
    int unsigned idle_polls = 0;
    commands = 0;
    quit = 0;
    vif.remote = 1'b1;
    vif.tck_run = 1'b0;
    while (commands < max_commands) begin
      status = blh_rbb_step(int'(vif.tdo), 1, tck, tms, tdi, trst_n);
      vif.remote_tck = tck[0];
      vif.remote_tms = tms[0];
      vif.remote_tdi = tdi[0];
      vif.remote_trst_n = trst_n[0];
      if (trace) follow(tck[0], tms[0], tdi[0], vif.tdo, trst_n[0]);
      if (status == RBB_QUIT) begin
        quit = 1;
        break;
      end
      if (status == RBB_IDLE) begin
        // Give up after about 30 s of wall-clock silence
        idle_polls++;
        if (idle_polls > 30000) begin
          blh_top_log::error("remote_bitbang client silent for 30 s");
          break;
        end
        #1ns;
      end else begin
        idle_polls = 0;
        commands++;
        // Hold each pin change for half a 50 MHz period
        if (status == RBB_PINS) #10ns;
      end
    end
    vif.remote = 1'b0;
  endtask
endclass
