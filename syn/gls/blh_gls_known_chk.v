// Known control outputs at gate level

module blh_gls_known_chk;

  integer checked_cycles;
  integer errors;

  wire por_released = (blh_gls_tb.dut.por_n === 1'b1);

  wire [1023:0] control_outputs = {
    blh_gls_tb.dut.part_scan_en,
    blh_gls_tb.dut.part_tp_en,
    blh_gls_tb.dut.part_cg_en,
    blh_gls_tb.dut.part_clamp,
    blh_gls_tb.dut.part_reset_req,
    blh_gls_tb.dut.part_quiesce_req,
    blh_gls_tb.dut.sm_done,
    blh_gls_tb.dut.sm_result,
    blh_gls_tb.dut.sm_fault_valid,
    blh_gls_tb.dut.sm_fault_partition,
    blh_gls_tb.dut.sm_fault_code,
    blh_gls_tb.dut.sm_fault_interval,
    blh_gls_tb.dut.irq,
    blh_gls_tb.dut.PREADY,
    blh_gls_tb.dut.PSLVERR,
    blh_gls_tb.dut.ate_in_ready,
    blh_gls_tb.dut.ate_out_valid,
    blh_gls_tb.dut.tdo_en
  };

  initial begin
    checked_cycles = 0;
    errors = 0;
  end

  // Check every clk cycle from the first one after por_n releases, through
  // the warm reset as well, because the guard holds the partition outputs
  // and the central outputs reset to 0
  always @(posedge blh_gls_tb.dut.clk) begin
    if (por_released) begin
      checked_cycles <= checked_cycles + 1;
      if (^control_outputs === 1'bx) begin
        errors <= errors + 1;
        if (errors < 10) begin
          $display("GLS: unknown control output at %0t ps", $time);
          $display("GLS:   scan_en %b tp_en %h cg_en %b clamp %b reset_req %b quiesce_req %b",
                   blh_gls_tb.dut.part_scan_en, blh_gls_tb.dut.part_tp_en,
                   blh_gls_tb.dut.part_cg_en, blh_gls_tb.dut.part_clamp,
                   blh_gls_tb.dut.part_reset_req, blh_gls_tb.dut.part_quiesce_req);
          $display("GLS:   sm_done %b sm_result %h sm_fault %b %h %h %h irq %b",
                   blh_gls_tb.dut.sm_done, blh_gls_tb.dut.sm_result, blh_gls_tb.dut.sm_fault_valid,
                   blh_gls_tb.dut.sm_fault_partition, blh_gls_tb.dut.sm_fault_code,
                   blh_gls_tb.dut.sm_fault_interval, blh_gls_tb.dut.irq);
          $display("GLS:   PREADY %b PSLVERR %b", blh_gls_tb.dut.PREADY, blh_gls_tb.dut.PSLVERR);
          $display("GLS:   ate_in_ready %b ate_out_valid %b tdo_en %b", blh_gls_tb.dut.ate_in_ready,
                   blh_gls_tb.dut.ate_out_valid, blh_gls_tb.dut.tdo_en);
        end
      end
    end
  end

  // Report the verdict
  final begin
    if (checked_cycles == 0) begin
      $display("GLS: FAIL, por_n never released");
    end else if (errors != 0) begin
      $display("GLS: FAIL, %0d of %0d cycles with an unknown control output", errors,
               checked_cycles);
    end else begin
      $display("GLS: PASS, control outputs known for %0d cycles after por_n released",
               checked_cycles);
    end
  end

endmodule
