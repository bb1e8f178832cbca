// ATE agent, one input and one output stream per channel group

class blh_ate_agent;
  localparam int unsigned GROUPS = blh_pkg::NUM_GROUPS;

  virtual blh_ate_if vif;
  int unsigned valid_percent = 70;
  int unsigned ready_percent = 70;

  bit [7:0] in_beats[GROUPS][$];
  bit [7:0] out_beats[GROUPS][$];
  int unsigned in_taken[GROUPS];

  protected bit presenting[GROUPS];
  protected bit out_waiting[GROUPS];
  protected bit [7:0] out_held[GROUPS];

  function new(virtual blh_ate_if vif);
    this.vif = vif;
  endfunction

  task init();
    vif.in_valid  = '0;
    vif.in_data   = '0;
    vif.out_ready = '0;
  endtask

  // Split words of the owned width into beats of the owned groups
  function void load_stream(blh_ate_word_t words[$], int unsigned base, int unsigned count);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      in_beats[g].delete();
      out_beats[g].delete();
      in_taken[g] = 0;
    end
    foreach (words[i]) begin
      for (int unsigned j = 0; j < count; j++) in_beats[base+j].push_back(words[i][8*j+:8]);
    end
  endfunction

  // Words collected on the owned output groups, complete words only
  function void output_words(int unsigned base, int unsigned count, ref blh_ate_word_t words[$]);
    int unsigned beats;
    words.delete();
    beats = out_beats[base].size();
    for (int unsigned j = 1; j < count; j++) begin
      if (out_beats[base+j].size() < beats) beats = out_beats[base+j].size();
    end
    for (int unsigned i = 0; i < beats; i++) begin
      blh_ate_word_t word = '0;
      for (int unsigned j = 0; j < count; j++) word[8*j+:8] = out_beats[base+j][i];
      words.push_back(word);
    end
  endfunction

  // Stop presenting a group's input and forget its untaken beats
  function void drop_input(int unsigned group);
    in_beats[group].delete();
    presenting[group] = 0;
    vif.in_valid[group] = 1'b0;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (!presenting[g] && in_beats[g].size() > 0)
          presenting[g] = ($urandom % 100) < valid_percent;
        vif.in_valid[g]  = presenting[g];
        vif.in_data[g]   = presenting[g] ? in_beats[g][0] : 8'($urandom);
        vif.out_ready[g] = ($urandom % 100) < ready_percent;
      end
      #1ps;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (presenting[g] && vif.in_ready[g]) begin
          void'(in_beats[g].pop_front());
          in_taken[g]++;
          presenting[g] = 0;
        end
        if (out_waiting[g] && vif.out_valid[g] && vif.out_data[g] != out_held[g]) begin
          blh_top_log::error($sformatf(
                             "ATE output group %0d changed %h to %h before it transferred",
                             g,
                             out_held[g],
                             vif.out_data[g]
                             ));
        end
        if (vif.out_valid[g] && vif.out_ready[g]) begin
          out_beats[g].push_back(vif.out_data[g]);
          out_waiting[g] = 0;
        end else begin
          out_waiting[g] = vif.out_valid[g];
          out_held[g] = vif.out_data[g];
        end
      end
    end
  endtask
endclass
