// Scan partition with interleaved clock domains

  chain_state_t chain_pos;
  logic [NUM_CHAINS-1:0] domain_mask[NUM_DOMAINS];

  // Give chain c to domain c mod D
  function automatic void set_domain_masks();
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        domain_mask[domain][chain] = (chain % NUM_DOMAINS == domain);
      end
    end
  endfunction

  // Capture function, local to each domain
  function automatic logic [NUM_CHAINS-1:0] rotate(input logic [NUM_CHAINS-1:0] value,
                                                   input int amount);
    logic [NUM_CHAINS-1:0] result;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      result[chain] = value[(chain+amount)%NUM_CHAINS];
    end
    return result;
  endfunction

  task automatic capture_domain(inout chain_state_t pos, input int domain);
    chain_state_t next;
    for (int j = 0; j < LENGTH; j++) begin
      next[j] = pos[j] ^ (rotate(pos[(j+1)%LENGTH], NUM_DOMAINS) & rotate(pos[j], 2 * NUM_DOMAINS))
          ^ pos[(j+LENGTH-1)%LENGTH] ^ NUM_CHAINS'(j);
    end
    for (int j = 0; j < LENGTH; j++) begin
      pos[j] = (pos[j] & ~domain_mask[domain]) | (next[j] & domain_mask[domain]);
    end
  endtask

  // Apply every capture pulse of the run configuration to one load
  task automatic capture_response(inout chain_state_t pos);
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      for (int pulse = 0; pulse < int'(cfg.pulses[domain]); pulse++) capture_domain(pos, domain);
    end
  endtask

  // Scan partition: chain c belongs to domain c mod D, a 1:r domain takes an
  // edge at the end of every cycle t with t mod r = 0 when cg_en was high
  assign scan_out = chain_pos[0];

  always @(posedge clk) begin
    chain_state_t next;
    next = chain_pos;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (cg_en[domain] && (cycle % (1 << cfg.ratio[domain]) == 0)) begin
        if (scan_en) begin
          for (int j = 0; j < LENGTH - 1; j++) begin
            next[j] = (next[j] & ~domain_mask[domain]) | (next[j+1] & domain_mask[domain]);
          end
          next[LENGTH-1] = (next[LENGTH-1] & ~domain_mask[domain]) | (scan_in & domain_mask[domain]);
        end else begin
          capture_domain(next, domain);
        end
      end
    end
    chain_pos <= next;
  end
