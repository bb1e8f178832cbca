// Known control outputs at gate level

module blh_gls_known_chk;

  // Cycles after both resets release before the outputs must be known
  localparam integer SETTLE_CYCLES = 8;

  integer settled_cycles;
  integer checked_cycles;
  integer errors;

  wire resets_released = (blh_gls_tb.dut.por_n === 1'b1) && (blh_gls_tb.dut.rst_n === 1'b1);

  wire [1023:0] control_outputs = {
    blh_gls_tb.dut.part_scan_en,
    blh_gls_tb.dut.part_tp_en,
    blh_gls_tb.dut.part_cg_en,
    blh_gls_tb.dut.part_clamp,
    blh_gls_tb.dut.part_reset_req,
    blh_gls_tb.dut.part_quiesce_req,
    blh_gls_tb.dut.sm_done,
    blh_gls_tb.dut.sm_fault_valid,
    blh_gls_tb.dut.irq,
    blh_gls_tb.dut.PREADY,
    blh_gls_tb.dut.PSLVERR,
    blh_gls_tb.dut.ate_in_ready,
    blh_gls_tb.dut.ate_out_valid,
    blh_gls_tb.dut.tdo_en
  };

  initial begin
    settled_cycles = 0;
    checked_cycles = 0;
    errors = 0;
  end

  // Check every clk cycle once the resets have settled
  always @(posedge blh_gls_tb.dut.clk) begin
    if (!resets_released) begin
      settled_cycles <= 0;
    end else if (settled_cycles < SETTLE_CYCLES) begin
      settled_cycles <= settled_cycles + 1;
    end else begin
      checked_cycles <= checked_cycles + 1;
      if (^control_outputs === 1'bx) begin
        errors <= errors + 1;
        if (errors < 10) begin
          $display("GLS: unknown control output at %0t ps: %b", $time, control_outputs);
        end
      end
    end
  end

  // Report the verdict
  final begin
    if (checked_cycles == 0) begin
      $display("GLS: FAIL, the resets never released");
    end else if (errors != 0) begin
      $display("GLS: FAIL, %0d of %0d cycles with an unknown control output", errors,
               checked_cycles);
    end else begin
      $display("GLS: PASS, control outputs known for %0d cycles after reset", checked_cycles);
    end
  end

endmodule
