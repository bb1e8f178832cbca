// Safety-manager agent

// One sm_done pulse
typedef struct {
  int unsigned partition;
  int unsigned result;
  longint unsigned cycle;
} blh_top_done_t;

// One fault report taken from the stream
typedef struct {
  int unsigned partition;
  int unsigned code;
  int unsigned interval;
  longint unsigned cycle;
} blh_top_report_t;

class blh_sm_agent;
  localparam int unsigned PARTS = blh_build_pkg::NUM_PARTITIONS;

  virtual blh_sm_if vif;
  // Percentage of cycles with fault_ready high
  int unsigned ready_percent = 50;
  blh_top_done_t dones[$];
  blh_top_report_t reports[$];
  int unsigned irq_cycles;
  longint unsigned cycle;

  protected bit held_valid;
  protected bit [31:0] held_fields;

  function new(virtual blh_sm_if vif);
    this.vif = vif;
  endfunction

  task init();
    vif.test_req = '0;
    vif.abort = '0;
    vif.fault_ready = 1'b0;
  endtask

  // Pulse one request bit for a cycle
  task request(int unsigned partition);
    @(negedge vif.clk);
    vif.test_req[partition] = 1'b1;
    @(negedge vif.clk);
    vif.test_req[partition] = 1'b0;
  endtask

  task abort(int unsigned partition);
    @(negedge vif.clk);
    vif.abort[partition] = 1'b1;
    @(negedge vif.clk);
    vif.abort[partition] = 1'b0;
  endtask

  // Watch done pulses and take fault reports with random ready
  task run();
    forever begin
      bit ready;
      @(negedge vif.clk);
      cycle++;
      for (int unsigned p = 0; p < PARTS; p++) begin
        if (vif.done[p]) begin
          blh_top_done_t item;
          item.partition = p;
          item.result = vif.result[p];
          item.cycle = cycle;
          dones.push_back(item);
          blh_top_log::info($sformatf("sm_done partition %0d result %0d", p, item.result));
        end
      end
      if (vif.irq) irq_cycles++;

      // Fields must hold while a report waits
      if (held_valid && vif.fault_valid &&
          held_fields != {vif.fault_partition, vif.fault_code, vif.fault_interval}) begin
        blh_top_log::error("fault report changed while waiting for ready");
      end
      ready = ($urandom % 100) < ready_percent;
      vif.fault_ready = ready;
      if (vif.fault_valid && ready) begin
        blh_top_report_t item;
        item.partition = vif.fault_partition;
        item.code = vif.fault_code;
        item.interval = vif.fault_interval;
        item.cycle = cycle;
        reports.push_back(item);
        blh_top_log::info($sformatf(
                          "fault report partition %0d code %0d interval %0d",
                          item.partition,
                          item.code,
                          item.interval
                          ));
        held_valid = 0;
      end else begin
        held_valid  = vif.fault_valid;
        held_fields = 32'({vif.fault_partition, vif.fault_code, vif.fault_interval});
      end
    end
  endtask

  // Remove and return the first done of a partition; 0 if none
  function bit take_done(int unsigned partition, output blh_top_done_t item);
    foreach (dones[i]) begin
      if (dones[i].partition == partition) begin
        item = dones[i];
        dones.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  function bit take_report(int unsigned partition, output blh_top_report_t item);
    foreach (reports[i]) begin
      if (reports[i].partition == partition) begin
        item = reports[i];
        reports.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction
endclass
