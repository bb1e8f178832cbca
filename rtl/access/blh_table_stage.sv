// Table word staging of one master

module blh_table_stage
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                stage_write,
    input  logic                                stage_commit,
    input  logic             [TABLE_ADDR_W-1:0] entry_addr,
    input  logic             [             1:0] part,
    input  logic             [      DATA_W-1:0] data,
    output logic                                commit_match,
    output blh_table_entry_t                    commit_entry
);

  logic [TABLE_ADDR_W-1:0] tag_q;
  logic [STAGED_PARTS-1:0] staged_q;
  logic [STAGED_PARTS-1:0] staged_d;
  logic [STAGED_PARTS-1:0][DATA_W-1:0] data_q;
  logic [STAGED_PARTS-1:0] part_onehot;

  assign part_onehot = STAGED_PARTS'(1) << part;

  // Track the staged parts of one entry
  always_comb begin
    staged_d = staged_q;
    if (stage_commit) begin
      staged_d = '0;
    end else if (stage_write) begin
      staged_d = (tag_q == entry_addr) ? (staged_q | part_onehot) : part_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      staged_q <= '0;
    end else begin
      if (stage_write || stage_commit) begin
        staged_q <= staged_d;
      end
      if (stage_write) begin
        tag_q <= entry_addr;
      end
    end
  end

  // Staged data carries no control, so it takes no reset
  always_ff @(posedge clk) begin
    if (stage_write) begin
      data_q[part] <= data;
    end
  end

  // Commit needs all four parts for this entry
  assign commit_match = (staged_q == '1) && (tag_q == entry_addr);

  always_comb begin
    commit_entry = '0;
    commit_entry.seed = {data_q[PART_SEED_HI[1:0]], data_q[PART_SEED_LO[1:0]]};
    commit_entry.golden = {data_q[PART_GOLDEN_HI[1:0]], data_q[PART_GOLDEN_LO[1:0]]};
    commit_entry.ctrl = blh_interval_ctrl_t'(data);
  end

endmodule
