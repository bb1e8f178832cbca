// Expected signatures of a BIST run

  // Work out every interval and pattern signature of the run. Each load is
  // unloaded through the compactor after the partition's capture_response.
  task automatic build_expected(input int interval_count, input int chain_length);
    chain_state_t pos;
    chain_state_t loaded;
    chain_state_t response;
    logic have_response;
    int response_interval;
    int response_pattern;
    blh_misr_model misr;
    blh_misr_model pattern_misr;
    misr = new();
    pattern_misr = new();
    have_response = 1'b0;
    response_interval = 0;
    response_pattern = 0;
    misr.clear();
    for (int interval = 0; interval <= interval_count; interval++) begin
      int count;
      count = (interval < interval_count) ? patterns_of[interval] : 1;
      if (interval < interval_count) begin
        prpg_model.reseed(table_entries[interval].seed, table_entries[interval].ctrl.hold_threshold,
                          table_entries[interval].ctrl.weight_en);
      end
      for (int pattern = 0; pattern < count; pattern++) begin
        pattern_misr.clear();
        for (int j = 0; j < chain_length; j++) begin
          if (interval < interval_count) loaded[j] = prpg_model.step_bist();
          if (have_response) begin
            misr.step(compactor_model.compact(response[j], cfg.chain_mask));
            pattern_misr.step(compactor_model.compact(response[j], cfg.chain_mask));
          end
        end
        if (have_response) begin
          expected_pattern_signature[response_interval][response_pattern] = pattern_misr.state;
          if (response_pattern == patterns_of[response_interval] - 1) begin
            expected_signature[response_interval] = misr.state;
            misr.clear();
          end
        end
        if (interval == interval_count) break;
        pos = loaded;
        capture_response(pos);
        response = pos;
        have_response = 1'b1;
        response_interval = interval;
        response_pattern = pattern;
      end
    end
  endtask
