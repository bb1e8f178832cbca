// Partition side of the reset handshake

  logic reset_req_q;
  logic reset_done_q;

  // Let the partition answer reset_req as a four-phase handshake: reset_done
  // rises only after reset_req was seen high and falls only after it was
  // seen low
  always_ff @(posedge clk) begin
    reset_req_q  <= part_reset_req;
    reset_done_q <= part_reset_done;
  end

  always_comb begin
    if (!init_q && part_reset_done != reset_done_q) begin
      assume (part_reset_done == reset_req_q);
    end
  end
