// Sample partition captures from kyupy

// Replaces the state of each normal-pass capture window with the state that
// kyupy captured from the same load, and counts loads that differ
class blh_sample_capture_model extends blh_part_capture_model;
  blh_chain_bits_t loaded[$][$];
  blh_chain_bits_t captured[$][$];
  int unsigned load_errors;

  virtual function void capture(blh_scan_state state, bit [7:0] tp_en, int unsigned pulses[DOMAINS],
                                blh_capture_ctx_t ctx);
    if (ctx.rerun || ctx.window >= captured.size()) begin
      for (int unsigned j = 0; j < state.length; j++) state.unknown[j] = '1;
      return;
    end
    for (int unsigned j = 0; j < state.length; j++) begin
      if (state.value[j] != loaded[ctx.window][j]) begin
        load_errors++;
        if (load_errors <= 4) begin
          $display("ERROR sample window %0d position %0d: model load %h, kyupy flow load %h",
                   ctx.window, j, state.value[j], loaded[ctx.window][j]);
        end
      end
      state.value[j]   = captured[ctx.window][j];
      state.unknown[j] = '0;
    end
  endfunction
endclass
