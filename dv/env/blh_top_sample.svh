// Sample partition run checked against kyupy, included in blh_top_tests

// Read the sample run description: intervals with seed, patterns, tp_en,
// hold threshold and weight enable
function bit read_sample_run(string path, blh_top_run run, output int unsigned pulses);
  int file;
  string line;
  pulses = 1;
  file   = $fopen(path, "r");
  if (file == 0) begin
    blh_top_log::error($sformatf("cannot read %s", path));
    return 0;
  end
  run.entries.delete();
  while ($fgets(
      line, file
  )) begin
    string key;
    int unsigned k;
    bit [63:0] seed;
    int unsigned patterns;
    int unsigned tp_en;
    int unsigned hold;
    int unsigned weight_en;
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "pulses %d", pulses) == 1) continue;
    if ($sscanf(
            line,
            "interval %d seed %h patterns %d tp_en %h hold %d weight %d",
            k,
            seed,
            patterns,
            tp_en,
            hold,
            weight_en
        ) == 6) begin
      blh_interval_entry entry = new(seed, 0, patterns, 8'(tp_en), weight_en[0], 4'(hold));
      run.entries.push_back(entry);
    end
  end
  $fclose(file);
  run.cfg.intervals = run.entries.size();
  return run.entries.size() > 0;
endfunction

// Turn a chain-major vector (bit chain * length + position) into states
function void vector_to_state(string text, int unsigned length, ref blh_chain_bits_t state[$]);
  bit [CHAINS*blh_build_pkg::MAX_CHAIN_LEN-1:0] value;
  void'($sscanf(text, "%h", value));
  state.delete();
  for (int unsigned j = 0; j < length; j++) begin
    blh_chain_bits_t bits;
    for (int unsigned c = 0; c < CHAINS; c++) bits[c] = value[c*length+j];
    state.push_back(bits);
  end
endfunction

function string state_to_vector(blh_chain_bits_t state[$], int unsigned length);
  bit [CHAINS*blh_build_pkg::MAX_CHAIN_LEN-1:0] value = '0;
  for (int unsigned j = 0; j < length; j++) begin
    for (int unsigned c = 0; c < CHAINS; c++) value[c*length+j] = state[j][c];
  end
  return $sformatf("%0h", value);
endfunction

task sample_kyupy();
  blh_top_run run;
  blh_sample_capture_model captures;
  string run_path;
  string expected_path;
  string capture_path;
  string signature_path;
  int unsigned pulses;
  int file;
  string line;
  int unsigned chains;
  int unsigned length;
  int unsigned header_pulses;
  int unsigned p = 0;

  if (!env.part_vif.sample_select) begin
    blh_top_log::error("partition 0 does not hold the sample core in this testbench build");
    return;
  end
  if (!$value$plusargs("SAMPLE_RUN=%s", run_path)) run_path = "dv/tests/cases/blh_sample_run.txt";
  if (!$value$plusargs("SAMPLE_EXPECTED=%s", expected_path)) begin
    expected_path = {out_dir, "/sample_expected.cap"};
  end
  capture_path = {out_dir, "/sample_observed.cap"};
  signature_path = {out_dir, "/sample_signatures.sig"};

  // Build the run from the description
  run = new(p);
  if (!read_sample_run(run_path, run, pulses)) return;

  // Read the captures kyupy gives for the run's loads
  captures = new();
  file = $fopen(expected_path, "r");
  if (file == 0) begin
    blh_top_log::error($sformatf("cannot read %s", expected_path));
    return;
  end
  chains = 0;
  while ($fgets(
      line, file
  )) begin
    int unsigned interval;
    int unsigned pattern;
    int unsigned tp_en;
    string loaded;
    string captured;
    blh_chain_bits_t loaded_state[$];
    blh_chain_bits_t captured_state[$];
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "chains %d length %d pulses %d", chains, length, header_pulses) == 3)
      continue;
    if ($sscanf(line, "P %d %d %h %s %s", interval, pattern, tp_en, loaded, captured) == 5) begin
      vector_to_state(loaded, length, loaded_state);
      vector_to_state(captured, length, captured_state);
      captures.loaded.push_back(loaded_state);
      captures.captured.push_back(captured_state);
    end
  end
  $fclose(file);
  blh_top_log::check("sample chains in the kyupy captures", chains, CHAINS);
  blh_top_log::check("sample capture pulses in the kyupy captures", header_pulses, pulses);
  run.cfg.chain_length = length;
  run.cfg.divider = 2;
  for (int unsigned d = 0; d < DOMAINS; d++) run.cfg.pulses[d] = pulses;
  run.part = captures;
  blh_top_log::info($sformatf(
                    "sample run: %0d intervals, %0d patterns, %0d kyupy captures, chains of %0d",
                    run.cfg.intervals,
                    run.total_patterns(),
                    captures.captured.size(),
                    length
                    ));
  if (captures.captured.size() != run.total_patterns()) begin
    blh_top_log::error(
        $sformatf(
        "%0d kyupy captures for %0d patterns", captures.captured.size(), run.total_patterns()));
    return;
  end

  // Goldens from the model on kyupy's captures
  run.compute();
  blh_top_log::check("model loads that differ from the kyupy flow's", captures.load_errors, 0);
  blh_top_log::check("model result on kyupy captures", run.model.result, MODEL_PASS);

  // Run the design and keep the unloads and the capture dump
  program_globals();
  env.scoreboard.keep_dumps  = 1;
  env.scoreboard.dump_length = length;
  env.program_config(run);
  env.program_table(run);
  env.check_programmed(run);
  env.run_and_check(run, 2_000_000, 1, 1);
  env.scoreboard.keep_dumps = 0;
  write_capture_dump(run, capture_path, pulses);
  write_signature_dump(run, signature_path);
endtask

// Observed loaded and captured state of every window
task write_capture_dump(blh_top_run run, string path, int unsigned pulses);
  int file = $fopen(path, "w");
  int unsigned window = 0;
  int unsigned length = run.cfg.chain_length;
  blh_top_log::check("capture dump windows", env.scoreboard.dump_windows.size(),
                     run.total_patterns());
  $fdisplay(file, "# sample partition captures observed at the partition ports");
  $fdisplay(file, "chains %0d length %0d pulses %0d", CHAINS, length, pulses);
  for (int unsigned k = 0; k < run.cfg.intervals; k++) begin
    for (int unsigned pattern = 0; pattern < run.entries[k].patterns; pattern++) begin
      if (window < env.scoreboard.dump_windows.size()) begin
        blh_top_log::check("dump window number", env.scoreboard.dump_windows[window], window);
        $fdisplay(file, "P %0d %0d %02h %s %s", k, pattern, run.entries[k].tp_en, state_to_vector(
                  env.scoreboard.dump_loaded[window], length), state_to_vector(
                  env.scoreboard.dump_captured[window], length));
      end
      window++;
    end
  end
  $fclose(file);
  blh_top_log::info($sformatf("wrote %s", path));
endtask

// MISR input vectors of every interval from the observed unloads
task write_signature_dump(blh_top_run run, string path);
  blh_compactor_model compactor = new();
  blh_misr_model misr = new();
  int file = $fopen(path, "w");
  int unsigned length = run.cfg.chain_length;
  int unsigned unload = length;
  $fdisplay(file, "# sample partition MISR streams from the observed unloads");
  for (int unsigned k = 0; k < run.cfg.intervals; k++) begin
    int unsigned cycles = run.entries[k].patterns * length;
    bit [63:0] vectors[$];
    misr.clear();
    for (int unsigned t = 0; t < cycles; t++) begin
      blh_lane_bits_t  lanes;
      blh_chain_bits_t bits = '0;
      if (unload < env.scoreboard.unloads[0].size()) bits = env.scoreboard.unloads[0][unload];
      else blh_top_log::error($sformatf("unload %0d was not observed", unload));
      lanes = compactor.compact(bits, run.cfg.chain_mask);
      vectors.push_back(blh_misr_model::place(lanes));
      misr.step(lanes);
      unload++;
    end
    blh_top_log::check($sformatf("signature of interval %0d from the observed unloads", k),
                       misr.state, run.entries[k].golden);
    $fdisplay(file, "S 0 %0d -1 %0d %016h", k, cycles, misr.state);
    foreach (vectors[t]) $fdisplay(file, "%016h", vectors[t]);
  end
  $fclose(file);
  blh_top_log::info($sformatf("wrote %s", path));
endtask
