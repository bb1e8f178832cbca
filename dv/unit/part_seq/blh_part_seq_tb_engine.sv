// Scan engine stand-in for the sequencer testbench

module blh_part_seq_tb_engine
  import blh_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             phase_ref,
    input  logic            [SE_DEPTH_W-1:0] se_depth,
    input  logic                             seq_scan_start,
    input  logic                             seq_scan_abort,
    output logic                             scan_seq_idle,
    output blh_slice_done_t                  scan_seq_done,
    output blh_part_ctrl_t                   scan_seq_ctrl
);

  // Run shape, set by the test
  int unsigned run_cycles = 40;
  int unsigned window_cycles = 4;
  int unsigned gap_cycles = 2;
  int unsigned scan_en_delay = 2;
  logic [NUM_TP-1:0] tp_value = 8'hA5;
  blh_result_e run_result = RESULT_FAIL;
  logic [MAX_INTERVALS-1:0] run_bitmap = 16'h0012;

  int unsigned cycle;
  int unsigned window_count;
  bit running;
  bit stopping;
  bit window_open;
  logic [7:0] scan_en_pipe;
  logic [1:0] phase_q;
  logic [1:0] phase_now;
  bit window_edge;
  int unsigned scan_on_count;
  bit cells_ready;

  // Open and close windows only where cg_en then moves at the port right
  // after a reference cycle. The port lags window_open by two cycles, so
  // window_open changes at the end of phase 2.
  always_ff @(posedge clk) phase_q <= phase_ref ? 2'd1 : phase_q + 2'd1;
  assign phase_now   = phase_ref ? 2'd0 : phase_q;
  assign window_edge = phase_now == 2'd2;

  // Open the first window only once the scan cells, behind the partition's
  // own pipeline, see scan_en high
  assign cells_ready = scan_on_count > int'(se_depth) + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_on_count <= 0;
    end else if (!scan_seq_ctrl.scan_en) begin
      scan_on_count <= 0;
    end else if (!cells_ready) begin
      scan_on_count <= scan_on_count + 1;
    end
  end

  // Run windows until done or stopped. An open window always completes,
  // and scan_en falls through a short pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 0;
      stopping <= 0;
      window_open <= 0;
      cycle <= 0;
      window_count <= 0;
      scan_en_pipe <= '0;
      scan_seq_ctrl <= '{
          scan_en: 1'b0,
          tp_en: '0,
          cg_en: '0,
          clamp: 1'b0,
          reset_req: 1'b0,
          quiesce_req: 1'b0
      };
      scan_seq_done <= '0;
    end else begin
      scan_seq_done.valid <= 1'b0;
      if (seq_scan_start) begin
        running <= 1;
        stopping <= 0;
        cycle <= 0;
        window_count <= 0;
        window_open <= 0;
      end else if (running) begin
        cycle <= cycle + 1;
        if (seq_scan_abort) begin
          stopping <= 1;
        end
        if (window_open) begin
          if (window_count + 1 >= window_cycles && window_edge) begin
            window_open  <= 0;
            window_count <= 0;
          end else begin
            window_count <= window_count + 1;
          end
        end else if (!(stopping || seq_scan_abort) && cycle + 1 < run_cycles) begin
          if (window_count + 1 >= gap_cycles && window_edge && cells_ready) begin
            window_open  <= 1;
            window_count <= 0;
          end else begin
            window_count <= window_count + 1;
          end
        end
        if (!(stopping || seq_scan_abort) && cycle + 1 >= run_cycles && !window_open) begin
          running <= 0;
          scan_seq_done <= '{
              valid: 1'b1,
              result: run_result,
              fail_bitmap: run_bitmap,
              diag_overflow: 1'b0
          };
        end else if ((stopping || seq_scan_abort) && !window_open) begin
          running <= 0;
        end
      end
      scan_en_pipe <= {scan_en_pipe[6:0], running && !stopping && !seq_scan_abort};
      scan_seq_ctrl.scan_en <= scan_en_pipe[scan_en_delay];
      scan_seq_ctrl.tp_en <= running ? tp_value : '0;
      scan_seq_ctrl.cg_en <= window_open ? '1 : '0;
    end
  end

  assign scan_seq_idle = !running && !window_open && !scan_seq_ctrl.scan_en &&
      ((scan_en_pipe & ((8'd2 << scan_en_delay) - 8'd1)) == '0) && (scan_seq_ctrl.cg_en == '0);

endmodule
