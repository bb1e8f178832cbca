// Pattern generator unit testbench

module blh_prpg_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_model_pkg::*;

  localparam int unsigned BIST_INTERVALS = 8;
  localparam int unsigned STEPS_PER_INTERVAL = 100;
  localparam int unsigned LATENCY = 3;
  localparam real DENSITY_TOLERANCE = 0.12;
  localparam int unsigned DENSITY_MIN_BITS = 256;

  logic clk;
  logic rst_n;
  logic active;
  logic cfg_ate;
  logic [1:0] cfg_ate_count_log2;
  logic [NUM_WEIGHT_GROUPS-1:0][3:0] cfg_weight;
  logic step;
  logic flush;
  logic clear;
  logic reseed;
  logic [63:0] seed;
  logic [3:0] threshold;
  logic weight_en;
  logic [NUM_CHANNELS-1:0] inject;
  logic [NUM_CHAINS-1:0] scan_in;

  blh_prpg_model prpg_model = new();
  logic [NUM_CHAINS-1:0] expected_at[longint];
  bit density_at[longint];
  longint cycle;
  int errors;
  int checks;

  // Ones and bits seen per weight code, in weighted intervals without hold
  int unsigned density_ones[16];
  int unsigned density_bits[16];

  blh_prpg dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_prpg_active   (active),
      .cfg_ate           (cfg_ate),
      .cfg_ate_count_log2(cfg_ate_count_log2),
      .cfg_weight        (cfg_weight),
      .clk_prpg_step     (step),
      .clk_prpg_flush    (flush),
      .clk_prpg_clear    (clear),
      .clk_prpg_reseed   (reseed),
      .clk_prpg_seed     (seed),
      .clk_prpg_threshold(threshold),
      .clk_prpg_weight_en(weight_en),
      .clk_prpg_inject   (inject),
      .prpg_part_scan_in (scan_in)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Compare the output against the value due in this cycle
  always @(negedge clk) begin
    if (rst_n && expected_at.exists(cycle)) begin
      checks++;
      if (scan_in !== expected_at[cycle]) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR cycle %0d: scan_in %h expected %h", cycle, scan_in, expected_at[cycle]);
        end
      end
      expected_at.delete(cycle);
    end
    if (rst_n && density_at.exists(cycle)) begin
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        density_ones[cfg_weight[chain/8]] += scan_in[chain];
        density_bits[cfg_weight[chain/8]]++;
      end
      density_at.delete(cycle);
    end
  end

  // Density that the weight table gives each code
  function automatic real weight_density(input int code);
    case (code)
      1: return 0.25;
      2: return 0.75;
      3: return 0.125;
      4: return 0.875;
      default: return 0.5;
    endcase
  endfunction

  // Set the weight codes of every group in the testbench and the model
  task automatic set_weights(input int rotation, input bit random_codes);
    bit [3:0] codes[NUM_WEIGHT_GROUPS];
    for (int group = 0; group < NUM_WEIGHT_GROUPS; group++) begin
      cfg_weight[group] = random_codes ? 4'($urandom_range(15)) : 4'((group + rotation) % 16);
      codes[group] = cfg_weight[group];
    end
    prpg_model.set_weights(codes);
  endtask

  // Issue one step in the next cycle and predict its output
  task automatic do_step(input logic do_flush, input logic do_clear, input logic do_reseed,
                         input logic [63:0] new_seed, input logic [NUM_CHANNELS-1:0] word);
    logic [NUM_CHAINS-1:0] expected;
    step = 1'b1;
    flush = do_flush;
    clear = do_clear;
    reseed = do_reseed;
    seed = new_seed;
    inject = word;
    expected = '0;
    if (!do_flush) begin
      if (do_clear) prpg_model.clear();
      if (do_reseed) prpg_model.reseed(new_seed, threshold, weight_en);
      if (cfg_ate) expected = prpg_model.step_ate(word, 8 << cfg_ate_count_log2);
      else expected = prpg_model.step_bist();
    end
    expected_at[cycle+LATENCY] = expected;
    if (!do_flush && !cfg_ate && weight_en && threshold == 0) density_at[cycle+LATENCY] = 1'b1;
    @(negedge clk);
    step   = 1'b0;
    flush  = 1'b0;
    clear  = 1'b0;
    reseed = 1'b0;
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic logic [63:0] random_seed();
    return {$urandom, $urandom};
  endfunction

  initial begin
    rst_n  = 1'b0;
    active = 1'b1;
    cycle  = 0;
    errors = 0;
    checks = 0;
    foreach (density_ones[code]) begin
      density_ones[code] = 0;
      density_bits[code] = 0;
    end
    cfg_ate = 1'b0;
    cfg_ate_count_log2 = '0;
    step = 1'b0;
    flush = 1'b0;
    clear = 1'b0;
    reseed = 1'b0;
    seed = '0;
    threshold = '0;
    weight_en = 1'b0;
    inject = '0;
    set_weights(0, 1'b1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // BIST intervals with reseeds, gaps and flushes. Intervals 1 and 3 give
    // the groups every weight code in turn and run without hold, so that each
    // code's density can be measured.
    $display("prpg: BIST stream with hold and weighting");
    for (int interval = 0; interval < BIST_INTERVALS; interval++) begin
      threshold = (interval <= 3 && interval != 2) ? 4'd0 : 4'($urandom_range(15));
      weight_en = (interval % 2 == 1);
      idle_cycles(LATENCY + 2);
      set_weights(8 * (interval / 2), interval >= 4);
      do_step(1'b0, 1'b0, 1'b1, random_seed(), '0);
      for (int count = 1; count < STEPS_PER_INTERVAL; count++) begin
        idle_cycles($urandom_range(3) == 0 ? 0 : $urandom_range(3));
        do_step((count % 37) == 36, 1'b0, 1'b0, '0, '0);
      end
    end
    idle_cycles(LATENCY + 2);

    // Check the density of each weight code against the weight table
    for (int code = 0; code < 16; code++) begin
      real density;
      real table_density;
      table_density = weight_density(code);
      if (density_bits[code] < DENSITY_MIN_BITS) begin
        errors++;
        $display("ERROR weight code %0d: only %0d bits measured", code, density_bits[code]);
        continue;
      end
      density = real'(density_ones[code]) / real'(density_bits[code]);
      $display("prpg: weight code %0d density %0.3f over %0d bits, table %0.3f", code, density,
               density_bits[code], table_density);
      if (density < table_density - DENSITY_TOLERANCE ||
          density > table_density + DENSITY_TOLERANCE) begin
        errors++;
        $display("ERROR weight code %0d: density %0.3f, table gives %0.3f", code, density,
                 table_density);
      end
    end

    // ATE patterns at every owned width the build has
    $display("prpg: ATE stream with injection and clear");
    cfg_ate = 1'b1;
    for (int width_code = 0; width_code < 3; width_code++) begin
      if ((8 << width_code) <= NUM_CHANNELS) begin
        cfg_ate_count_log2 = 2'(width_code);
        for (int pattern = 0; pattern < 5; pattern++) begin
          for (int count = 0; count < 40; count++) begin
            idle_cycles($urandom_range(2) == 0 ? 0 : 1);
            do_step(1'b0, count == 0, 1'b0, '0, NUM_CHANNELS'({$urandom, $urandom}));
          end
        end
      end
    end
    idle_cycles(LATENCY + 2);

    // Leaving scan clears the output
    active = 1'b0;
    idle_cycles(2);
    checks++;
    if (scan_in !== '0) begin
      errors++;
      $display("ERROR scan_in not 0 outside scan");
    end

    if (expected_at.num() != 0) begin
      errors++;
      $display("ERROR %0d predicted outputs never checked", expected_at.num());
    end
    $display("prpg: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) begin
      $display("PASS blh_prpg_tb");
      $finish;
    end else begin
      $display("FAIL blh_prpg_tb");
      $fatal(1);
    end
  end

endmodule
