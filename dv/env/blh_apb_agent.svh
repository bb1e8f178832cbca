// APB4 master agent

class blh_apb_agent;
  virtual blh_apb_if vif;

  // Random idle cycles before a transfer, 0 to max_idle
  int unsigned max_idle = 2;
  // Check the exact wait states; tests clear it while snapshots may hold PREADY low
  bit strict_waits = 1;
  int unsigned hold_limit = 20000;

  // A window or table access may wait out a snapshot of any partition. A
  // held read has PREADY in access cycle 28 (small) or 29 (large) at the
  // latest, and a held write one cycle earlier.
  localparam int unsigned HELD_READ_WAITS = ((blh_build_pkg::NUM_PARTITIONS > 4) ? 29 : 28) - 1;
  localparam int unsigned HELD_WRITE_WAITS = HELD_READ_WAITS - 1;

  int unsigned transfers;
  int unsigned last_waits;

  // Serialize the test threads that share the port
  protected semaphore port = new(1);

  function new(virtual blh_apb_if vif);
    this.vif = vif;
  endfunction

  task reset();
    vif.PSEL = 1'b0;
    vif.PENABLE = 1'b0;
    vif.PWRITE = 1'b0;
    vif.PADDR = '0;
    vif.PWDATA = '0;
    vif.PSTRB = '0;
    vif.PPROT = '0;
  endtask

  // Run one transfer; inputs change at the falling edge
  task transfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit error, input bit idle = 1,
                input bit at_once = 0);
    int unsigned waits;
    int unsigned expected;
    int unsigned longest;
    port.get(1);
    if (idle) repeat ($urandom % (max_idle + 1)) @(negedge vif.clk);

    // Start in the current cycle when the caller is already at a falling edge
    if (!at_once) @(negedge vif.clk);
    vif.PSEL = 1'b1;
    vif.PENABLE = 1'b0;
    vif.PWRITE = write;
    vif.PADDR = addr;
    vif.PWDATA = write ? wdata : 32'($urandom);
    vif.PSTRB = write ? strb : 4'h0;
    vif.PPROT = 3'($urandom);
    @(negedge vif.clk);
    vif.PENABLE = 1'b1;
    #1ps;
    waits = 0;
    while (!vif.PREADY) begin
      @(negedge vif.clk);
      #1ps;
      waits++;
      // Keep waiting, because leaving a transfer open would break the protocol
      if (waits == hold_limit) begin
        blh_top_log::error(
            $sformatf(
            "APB %s %h: no PREADY in %0d cycles", write ? "write" : "read", addr, hold_limit));
      end
    end
    rdata = vif.PRDATA;
    error = vif.PSLVERR;
    expected = write ? 1 : 2;
    longest  = may_be_held(addr) ? (write ? HELD_WRITE_WAITS : HELD_READ_WAITS) : expected;
    if (waits < expected || (strict_waits && waits > longest)) begin
      blh_top_log::error($sformatf(
                         "APB %s %h: %0d wait states, expected %0d to %0d",
                         write ? "write" : "read",
                         addr,
                         waits,
                         expected,
                         strict_waits ? longest : hold_limit
                         ));
    end
    transfers++;
    last_waits = waits;
    @(negedge vif.clk);
    vif.PSEL = 1'b0;
    vif.PENABLE = 1'b0;
    vif.PADDR = 16'($urandom);
    vif.PWRITE = 1'($urandom);
    port.put(1);
  endtask

  // Name the partition windows and the interval tables
  static function bit may_be_held(bit [15:0] addr);
    return (addr >= blh_top_regs::window(0, 0) && addr < 16'h2000) ||
        addr >= blh_top_regs::table_part(0, 0, 0);
  endfunction

  // Write and check the error response
  task write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit error;
    transfer(1, addr, data, strb, rdata, error);
    if (error != expect_error) begin
      blh_top_log::error(
          $sformatf("APB write %h = %h: PSLVERR %0b, expected %0b", addr, data, error, expect_error
          ));
    end
  endtask

  // Read and check the error response
  task read(bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit error;
    transfer(0, addr, 0, 0, data, error);
    if (error != expect_error) begin
      blh_top_log::error($sformatf(
                         "APB read %h: PSLVERR %0b, expected %0b", addr, error, expect_error));
    end
  endtask

  // Read and compare under a mask
  task read_check(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      blh_top_log::error($sformatf(
                         "APB read %h%s: %h, expected %h under mask %h",
                         addr,
                         what == "" ? "" : {" (", what, ")"},
                         data,
                         expected,
                         mask
                         ));
    end
  endtask
endclass
