// Top-level port toggle monitor

module blh_port_toggle_mon
  import blh_pkg::*;
(
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic phase_ref,
    input logic PSEL,
    input logic PENABLE,
    input logic PWRITE,
    input logic [ADDR_W-1:0] PADDR,
    input logic [DATA_W-1:0] PWDATA,
    input logic [3:0] PSTRB,
    input logic [2:0] PPROT,
    input logic [DATA_W-1:0] PRDATA,
    input logic PREADY,
    input logic PSLVERR,
    input logic tck,
    input logic tms,
    input logic tdi,
    input logic tdo,
    input logic tdo_en,
    input logic trst_n,
    input logic [NUM_PARTITIONS-1:0] sm_test_req,
    input logic [NUM_PARTITIONS-1:0] sm_abort,
    input logic [NUM_PARTITIONS-1:0] sm_done,
    input logic [NUM_PARTITIONS-1:0][3:0] sm_result,
    input logic sm_fault_valid,
    input logic sm_fault_ready,
    input logic [PART_W-1:0] sm_fault_partition,
    input logic [3:0] sm_fault_code,
    input logic [INTERVAL_W-1:0] sm_fault_interval,
    input logic irq,
    input logic [NUM_GROUPS-1:0] ate_in_valid,
    input logic [NUM_GROUPS-1:0] ate_in_ready,
    input logic [NUM_GROUPS-1:0][GROUP_W-1:0] ate_in_data,
    input logic [NUM_GROUPS-1:0] ate_out_valid,
    input logic [NUM_GROUPS-1:0] ate_out_ready,
    input logic [NUM_GROUPS-1:0][GROUP_W-1:0] ate_out_data,
    input logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] part_scan_in,
    input logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] part_scan_out,
    input logic [NUM_PARTITIONS-1:0] part_scan_en,
    input logic [NUM_PARTITIONS-1:0][NUM_TP-1:0] part_tp_en,
    input logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] part_cg_en,
    input logic [NUM_PARTITIONS-1:0] part_clamp,
    input logic [NUM_PARTITIONS-1:0] part_reset_req,
    input logic [NUM_PARTITIONS-1:0] part_reset_done,
    input logic [NUM_PARTITIONS-1:0] part_quiesce_req,
    input logic [NUM_PARTITIONS-1:0] part_quiesce_ack
);

  int file;
  string folder;

  // Open the record in the run's output folder
  initial begin
    file = 0;
    if ($value$plusargs("OUT=%s", folder)) begin
      file = $fopen({folder, "/port_toggles.txt"}, "w");
      if (file == 0) $error("port toggle monitor: cannot open %s/port_toggles.txt", folder);
    end
  end

  // Record every port bit
  blh_port_toggle_bits #(
      .NAME ("clk"),
      .WIDTH($bits(clk))
  ) u_clk (
      .value(clk),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("por_n"),
      .WIDTH($bits(por_n))
  ) u_por_n (
      .value(por_n),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("rst_n"),
      .WIDTH($bits(rst_n))
  ) u_rst_n (
      .value(rst_n),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("phase_ref"),
      .WIDTH($bits(phase_ref))
  ) u_phase_ref (
      .value(phase_ref),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PSEL"),
      .WIDTH($bits(PSEL))
  ) u_psel (
      .value(PSEL),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PENABLE"),
      .WIDTH($bits(PENABLE))
  ) u_penable (
      .value(PENABLE),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PWRITE"),
      .WIDTH($bits(PWRITE))
  ) u_pwrite (
      .value(PWRITE),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PADDR"),
      .WIDTH($bits(PADDR))
  ) u_paddr (
      .value(PADDR),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PWDATA"),
      .WIDTH($bits(PWDATA))
  ) u_pwdata (
      .value(PWDATA),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PSTRB"),
      .WIDTH($bits(PSTRB))
  ) u_pstrb (
      .value(PSTRB),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PPROT"),
      .WIDTH($bits(PPROT))
  ) u_pprot (
      .value(PPROT),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PRDATA"),
      .WIDTH($bits(PRDATA))
  ) u_prdata (
      .value(PRDATA),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PREADY"),
      .WIDTH($bits(PREADY))
  ) u_pready (
      .value(PREADY),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("PSLVERR"),
      .WIDTH($bits(PSLVERR))
  ) u_pslverr (
      .value(PSLVERR),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("tck"),
      .WIDTH($bits(tck))
  ) u_tck (
      .value(tck),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("tms"),
      .WIDTH($bits(tms))
  ) u_tms (
      .value(tms),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("tdi"),
      .WIDTH($bits(tdi))
  ) u_tdi (
      .value(tdi),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("tdo"),
      .WIDTH($bits(tdo))
  ) u_tdo (
      .value(tdo),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("tdo_en"),
      .WIDTH($bits(tdo_en))
  ) u_tdo_en (
      .value(tdo_en),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("trst_n"),
      .WIDTH($bits(trst_n))
  ) u_trst_n (
      .value(trst_n),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_test_req"),
      .WIDTH($bits(sm_test_req))
  ) u_sm_test_req (
      .value(sm_test_req),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_abort"),
      .WIDTH($bits(sm_abort))
  ) u_sm_abort (
      .value(sm_abort),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_done"),
      .WIDTH($bits(sm_done))
  ) u_sm_done (
      .value(sm_done),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_result"),
      .WIDTH($bits(sm_result))
  ) u_sm_result (
      .value(sm_result),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_fault_valid"),
      .WIDTH($bits(sm_fault_valid))
  ) u_sm_fault_valid (
      .value(sm_fault_valid),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_fault_ready"),
      .WIDTH($bits(sm_fault_ready))
  ) u_sm_fault_ready (
      .value(sm_fault_ready),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_fault_partition"),
      .WIDTH($bits(sm_fault_partition))
  ) u_sm_fault_partition (
      .value(sm_fault_partition),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_fault_code"),
      .WIDTH($bits(sm_fault_code))
  ) u_sm_fault_code (
      .value(sm_fault_code),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("sm_fault_interval"),
      .WIDTH($bits(sm_fault_interval))
  ) u_sm_fault_interval (
      .value(sm_fault_interval),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("irq"),
      .WIDTH($bits(irq))
  ) u_irq (
      .value(irq),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("ate_in_valid"),
      .WIDTH($bits(ate_in_valid))
  ) u_ate_in_valid (
      .value(ate_in_valid),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("ate_in_ready"),
      .WIDTH($bits(ate_in_ready))
  ) u_ate_in_ready (
      .value(ate_in_ready),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("ate_in_data"),
      .WIDTH($bits(ate_in_data))
  ) u_ate_in_data (
      .value(ate_in_data),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("ate_out_valid"),
      .WIDTH($bits(ate_out_valid))
  ) u_ate_out_valid (
      .value(ate_out_valid),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("ate_out_ready"),
      .WIDTH($bits(ate_out_ready))
  ) u_ate_out_ready (
      .value(ate_out_ready),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("ate_out_data"),
      .WIDTH($bits(ate_out_data))
  ) u_ate_out_data (
      .value(ate_out_data),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_scan_in"),
      .WIDTH($bits(part_scan_in))
  ) u_part_scan_in (
      .value(part_scan_in),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_scan_out"),
      .WIDTH($bits(part_scan_out))
  ) u_part_scan_out (
      .value(part_scan_out),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_scan_en"),
      .WIDTH($bits(part_scan_en))
  ) u_part_scan_en (
      .value(part_scan_en),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_tp_en"),
      .WIDTH($bits(part_tp_en))
  ) u_part_tp_en (
      .value(part_tp_en),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_cg_en"),
      .WIDTH($bits(part_cg_en))
  ) u_part_cg_en (
      .value(part_cg_en),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_clamp"),
      .WIDTH($bits(part_clamp))
  ) u_part_clamp (
      .value(part_clamp),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_reset_req"),
      .WIDTH($bits(part_reset_req))
  ) u_part_reset_req (
      .value(part_reset_req),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_reset_done"),
      .WIDTH($bits(part_reset_done))
  ) u_part_reset_done (
      .value(part_reset_done),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_quiesce_req"),
      .WIDTH($bits(part_quiesce_req))
  ) u_part_quiesce_req (
      .value(part_quiesce_req),
      .file (file)
  );

  blh_port_toggle_bits #(
      .NAME ("part_quiesce_ack"),
      .WIDTH($bits(part_quiesce_ack))
  ) u_part_quiesce_ack (
      .value(part_quiesce_ack),
      .file (file)
  );

endmodule
