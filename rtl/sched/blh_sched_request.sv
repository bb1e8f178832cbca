// Scheduler request intake

module blh_sched_request
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_sched_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_PARTITIONS-1:0]              sm_test_req,
    input  logic [NUM_PARTITIONS-1:0]              sm_abort,
    input  logic [              31:0]              cfg_timer_period,
    input  logic [NUM_PARTITIONS-1:0]              cfg_keyon_mask,
    input  logic [NUM_PARTITIONS-1:0]              cfg_periodic_mask,
    input  logic [NUM_PARTITIONS-1:0]              cmd_start,
    input  logic                                   cmd_keyon,
    input  logic [NUM_PARTITIONS-1:0]              cmd_abort_run,
    input  logic [NUM_PARTITIONS-1:0]              admit_go,
    input  logic [NUM_PARTITIONS-1:0]              refuse_go,
    input  logic [NUM_PARTITIONS-1:0]              cancel_go,
    output logic [NUM_PARTITIONS-1:0]              abort_now,
    output logic [NUM_PARTITIONS-1:0]              pending_q,
    output logic [NUM_PARTITIONS-1:0][CLASS_W-1:0] pending_class_q,
    output logic [NUM_PARTITIONS-1:0]              cancel_q
);

  localparam int unsigned P = NUM_PARTITIONS;

  logic [P-1:0] sm_request_q;
  logic [P-1:0] sm_abort_q;

  logic [31:0] timer_period_q;
  logic [31:0] timer_count_q;
  logic timer_fire;

  logic [P-1:0] request_any;
  logic [P-1:0] request_accept;
  logic [P-1:0][CLASS_W-1:0] request_class;
  logic [P-1:0] rerequest_q;
  logic [P-1:0][CLASS_W-1:0] rerequest_class_q;

  // Register the safety-manager inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_request_q <= '0;
      sm_abort_q   <= '0;
    end else begin
      sm_request_q <= sm_test_req;
      sm_abort_q   <= sm_abort;
    end
  end

  // Count down the periodic timer, restarting on a new period
  assign timer_fire = (timer_period_q != '0) && (timer_count_q == 32'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_period_q <= '0;
      timer_count_q  <= '0;
    end else begin
      timer_period_q <= cfg_timer_period;
      if (cfg_timer_period != timer_period_q) begin
        timer_count_q <= cfg_timer_period;
      end else if (timer_fire) begin
        timer_count_q <= timer_period_q;
      end else if (timer_count_q != '0) begin
        timer_count_q <= timer_count_q - 32'd1;
      end
    end
  end

  // Merge request sources per partition
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic software;
      logic periodic;
      software = cmd_start[p] || (cmd_keyon && cfg_keyon_mask[p]);
      periodic = timer_fire && cfg_periodic_mask[p];
      request_any[p] = sm_request_q[p] || software || periodic;
      if (sm_request_q[p]) begin
        request_class[p] = CLASS_SM;
      end else if (software) begin
        request_class[p] = CLASS_SW;
      end else begin
        request_class[p] = CLASS_TIMER;
      end
      abort_now[p] = sm_abort_q[p] || cmd_abort_run[p];
    end
  end

  // Take a request unless an abort wins in the same cycle
  assign request_accept = request_any & ~abort_now;

  // Update the pending bits per partition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_class_q <= '0;
      cancel_q <= '0;
      rerequest_q <= '0;
      rerequest_class_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (admit_go[p] || refuse_go[p]) begin
          pending_q[p] <= request_accept[p];
          pending_class_q[p] <= request_class[p];
        end else if (cancel_go[p]) begin
          pending_q[p] <= rerequest_q[p] || request_accept[p];
          if (request_accept[p] && (!rerequest_q[p] ||
                                    (request_class[p] < rerequest_class_q[p]))) begin
            pending_class_q[p] <= request_class[p];
          end else begin
            pending_class_q[p] <= rerequest_class_q[p];
          end
        end else if (request_accept[p]) begin
          pending_q[p] <= 1'b1;
          if (!pending_q[p] || (request_class[p] < pending_class_q[p])) begin
            pending_class_q[p] <= request_class[p];
          end
        end

        // Cancel by abort, keeping requests that come after the abort. A
        // second abort before the first cancel is reported merges into it.
        if (cancel_go[p]) begin
          cancel_q[p] <= 1'b0;
        end else if (abort_now[p] && pending_q[p]) begin
          cancel_q[p] <= 1'b1;
        end

        if (cancel_go[p] || (cancel_q[p] && abort_now[p])) begin
          rerequest_q[p] <= 1'b0;
        end else if (cancel_q[p] && request_accept[p]) begin
          rerequest_q[p] <= 1'b1;
          if (!rerequest_q[p] || (request_class[p] < rerequest_class_q[p])) begin
            rerequest_class_q[p] <= request_class[p];
          end
        end
      end
    end
  end

endmodule
