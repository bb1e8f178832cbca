// Access unit testbench classes

package access_tb_pkg;

  import blh_build_pkg::*;
  import blh_pkg::*;

  localparam int MASTER_APB = 0;
  localparam int MASTER_TAP = 1;
  localparam int GROUPS = NUM_CHANNELS / 8;
  localparam bit [31:0] KEY = 32'h4C4F_434B;
  localparam bit [31:0] ID_VALUE = 32'h424C_0100;
  localparam bit [31:0] IDCODE_VALUE = 32'h1B1E_0001;
  localparam int ENTRY_BITS = 160;

  // Warm reset at the Access ports as the top level drives them. The freeze
  // passes the reach stages' delay on its way to Access, so it leads the core
  // reset by the slice flops' lead plus the reset controller's state flop, and
  // trails the release by the controller's trail plus those stages.
  localparam int FREEZE_TO_RESET = SLICE_FREEZE_LEAD + 1;

  // Latest access cycle of a read's PREADY while a snapshot holds it off
  localparam int HELD_READ_CYCLES = (NUM_PARTITIONS > 4) ? 29 : 28;
  localparam int RESET_TO_THAW = RESET_FREEZE_TRAIL + FABRIC_STAGES;

  typedef bit [15:0] addr_t;

  // Spec register offsets
  localparam bit [15:0] A_ID = 16'h000;
  localparam bit [15:0] A_BUILD = 16'h004;
  localparam bit [15:0] A_CHAINS = 16'h008;
  localparam bit [15:0] A_LOCK = 16'h010;
  localparam bit [15:0] A_BUDGET = 16'h014;
  localparam bit [15:0] A_HOLD_LIMIT = 16'h018;
  localparam bit [15:0] A_TIMER_PERIOD = 16'h01C;
  localparam bit [15:0] A_KEYON_MASK = 16'h020;
  localparam bit [15:0] A_PERIODIC_MASK = 16'h024;
  localparam bit [15:0] A_UPDATE_MASK = 16'h028;
  localparam bit [15:0] A_CMD_START = 16'h030;
  localparam bit [15:0] A_CMD_ABORT = 16'h034;
  localparam bit [15:0] A_CMD_RECOVER = 16'h038;
  localparam bit [15:0] A_CMD_KEYON = 16'h03C;
  localparam bit [15:0] A_QUIESCE_TIMEOUT = 16'h040;
  localparam bit [15:0] A_RESET_TIMEOUT = 16'h044;
  localparam bit [15:0] A_LOG_STALL_LIMIT = 16'h048;
  localparam bit [15:0] A_RERUN_LIMIT = 16'h04C;
  localparam bit [15:0] A_IRQ_STATUS = 16'h050;
  localparam bit [15:0] A_IRQ_ENABLE = 16'h054;
  localparam bit [15:0] A_PENDING = 16'h060;
  localparam bit [15:0] A_RUNNING = 16'h064;
  localparam bit [15:0] A_HELD = 16'h068;
  localparam bit [15:0] A_COUNTED = 16'h06C;
  localparam bit [15:0] A_OUT_OF_SERVICE = 16'h070;
  localparam bit [15:0] A_FAULTED = 16'h074;
  localparam bit [15:0] A_FAILLOG_STATUS = 16'h080;
  localparam bit [15:0] A_FAILLOG_INFO = 16'h084;
  localparam bit [15:0] A_FAILLOG_EXP_LO = 16'h088;
  localparam bit [15:0] A_FAILLOG_EXP_HI = 16'h08C;
  localparam bit [15:0] A_FAILLOG_ACT_LO = 16'h090;
  localparam bit [15:0] A_FAILLOG_ACT_HI = 16'h094;
  localparam bit [15:0] A_FAILLOG_POP = 16'h098;

  function automatic bit [15:0] a_ate_owner(int group);
    return 16'h0A0 + 16'(4 * group);
  endfunction

  function automatic bit [15:0] a_part_cost(int partition);
    return 16'h100 + 16'(4 * partition);
  endfunction

  function automatic bit [15:0] a_window(int partition, int offset);
    return 16'h1000 + 16'(256 * partition) + 16'(offset);
  endfunction

  function automatic bit [15:0] a_table(int partition, int entry, int part);
    return 16'h8000 + 16'(512 * partition) + 16'(32 * entry) + 16'(4 * part);
  endfunction

  // Window offsets
  localparam int W_RUN_CTRL = 'h00;
  localparam int W_TIMING = 'h04;
  localparam int W_CAPTURE = 'h08;
  localparam int W_STAGGER = 'h0C;
  localparam int W_RATIO = 'h10;
  localparam int W_ATE = 'h14;
  localparam int W_EXPECTED_CRC = 'h18;
  localparam int W_RESULT = 'h20;
  localparam int W_STATUS = 'h24;
  localparam int W_CHAIN_MASK = 'h40;
  localparam int W_WEIGHT = 'h60;

  // Reference CRC-32C, byte table form
  class crc32c_ref;
    bit [31:0] table_value[256];

    function new();
      bit [31:0] value;
      for (int index = 0; index < 256; index++) begin
        value = 32'(index);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          value = value[0] ? ((value >> 1) ^ 32'h82F6_3B78) : (value >> 1);
        end
        table_value[index] = value;
      end
    endfunction

    function bit [31:0] compute(byte unsigned data[$]);
      bit [31:0] crc;
      crc = 32'hFFFF_FFFF;
      foreach (data[index]) begin
        crc = table_value[(crc^32'(data[index]))&32'hFF] ^ (crc >> 8);
      end
      return ~crc;
    endfunction

    // Bytes of one entry in spec order
    function void append_entry(ref byte unsigned data[$], input bit [ENTRY_BITS-1:0] entry);
      for (int index = 0; index < ENTRY_BITS / 8; index++) begin
        data.push_back(entry[8*index+:8]);
      end
    endfunction
  endclass

  // Register map model from the interface specification
  class access_model;
    typedef enum {
      KIND_RO,
      KIND_RW,
      KIND_CFG,
      KIND_W1C,
      KIND_WO,
      KIND_LOCK
    } kind_e;

    virtual access_if vif;
    kind_e kind[addr_t];
    bit [31:0] mask[addr_t];
    bit [31:0] reset_value[addr_t];
    bit [31:0] value[addr_t];
    bit locked;
    bit [ENTRY_BITS-1:0] shadow[int];
    bit [ENTRY_BITS-1:0] active[int];
    int stage_entry[2];
    bit [3:0] stage_valid[2];
    bit [31:0] stage_data[2][4];

    // Expected pulses
    bit [31:0] expected_start[$];
    bit [31:0] expected_abort[$];
    bit [31:0] expected_recover[$];
    int expected_keyon;
    int expected_pops;
    bit [31:0] expected_irq_clear[$];

    function new(virtual access_if vif);
      bit [31:0] part_mask;
      bit [31:0] value_reset;
      this.vif  = vif;
      part_mask = 32'((64'd1 << NUM_PARTITIONS) - 1);

      // Global registers
      add(A_ID, KIND_RO, 0, 0);
      add(A_BUILD, KIND_RO, 0, 0);
      add(A_CHAINS, KIND_RO, 0, 0);
      add(A_LOCK, KIND_LOCK, 0, 0);
      add(A_BUDGET, KIND_CFG, 32'hFFFF, 32'hFFFF);
      add(A_HOLD_LIMIT, KIND_CFG, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      add(A_TIMER_PERIOD, KIND_CFG, 32'hFFFF_FFFF, 0);
      add(A_KEYON_MASK, KIND_CFG, part_mask, 0);
      add(A_PERIODIC_MASK, KIND_CFG, part_mask, 0);
      add(A_UPDATE_MASK, KIND_RW, part_mask, 0);
      add(A_CMD_START, KIND_WO, 0, 0);
      add(A_CMD_ABORT, KIND_WO, 0, 0);
      add(A_CMD_RECOVER, KIND_WO, 0, 0);
      add(A_CMD_KEYON, KIND_WO, 0, 0);
      add(A_QUIESCE_TIMEOUT, KIND_CFG, 32'hFFFF, 32'hFFFF);
      add(A_RESET_TIMEOUT, KIND_CFG, 32'hFFFF, 32'hFFFF);
      add(A_LOG_STALL_LIMIT, KIND_CFG, 32'hFFFF, 32'h0100);
      add(A_RERUN_LIMIT, KIND_CFG, 32'hFF_FFFF, 32'hFF_FFFF);
      add(A_IRQ_STATUS, KIND_W1C, 0, 0);
      add(A_IRQ_ENABLE, KIND_RW, 32'h1F, 0);
      add(A_PENDING, KIND_RO, 0, 0);
      add(A_RUNNING, KIND_RO, 0, 0);
      add(A_HELD, KIND_RO, 0, 0);
      add(A_COUNTED, KIND_RO, 0, 0);
      add(A_OUT_OF_SERVICE, KIND_RO, 0, 0);
      add(A_FAULTED, KIND_RO, 0, 0);
      add(A_FAILLOG_STATUS, KIND_RO, 0, 0);
      add(A_FAILLOG_INFO, KIND_RO, 0, 0);
      add(A_FAILLOG_EXP_LO, KIND_RO, 0, 0);
      add(A_FAILLOG_EXP_HI, KIND_RO, 0, 0);
      add(A_FAILLOG_ACT_LO, KIND_RO, 0, 0);
      add(A_FAILLOG_ACT_HI, KIND_RO, 0, 0);
      add(A_FAILLOG_POP, KIND_WO, 0, 0);
      for (int group = 0; group < GROUPS; group++) begin
        add(a_ate_owner(group), KIND_CFG, 32'h10F, 0);
      end
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        add(a_part_cost(partition), KIND_CFG, 32'h3FF, 0);
      end

      // Partition windows
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        add(a_window(partition, W_RUN_CTRL), KIND_CFG, 32'h7F7 | (32'(MAX_CHAIN_LEN - 1) << 16), 0);
        add(a_window(partition, W_TIMING), KIND_CFG, 32'h3FF, 32'h11);
        value_reset = 0;
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          value_reset |= 32'(1) << (3 * domain);
        end
        add(a_window(partition, W_CAPTURE), KIND_CFG, 32'((64'd1 << (3 * NUM_DOMAINS)) - 1),
            value_reset);
        value_reset = 0;
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          value_reset |= 32'(domain) << (4 * domain);
        end
        add(a_window(partition, W_STAGGER), KIND_CFG, 32'((64'd1 << (4 * NUM_DOMAINS)) - 1),
            value_reset);
        add(a_window(partition, W_RATIO), KIND_CFG, 32'((64'd1 << (2 * NUM_DOMAINS)) - 1), 0);
        add(a_window(partition, W_ATE), KIND_CFG, 32'hF33, 0);
        add(a_window(partition, W_EXPECTED_CRC), KIND_RW, 32'hFFFF_FFFF, 0);
        add(a_window(partition, W_RESULT), KIND_RO, 0, 0);
        add(a_window(partition, W_STATUS), KIND_RO, 0, 0);
        for (int word = 0; word < NUM_CHAINS / 32; word++) begin
          add(a_window(partition, W_CHAIN_MASK + 4 * word), KIND_CFG, 32'hFFFF_FFFF, 0);
        end
        for (int word = 0; word < NUM_CHAINS / 64; word++) begin
          add(a_window(partition, W_WEIGHT + 4 * word), KIND_CFG, 32'hFFFF_FFFF, 0);
        end
      end
      warm_reset();
    endfunction

    function void add(bit [15:0] addr, kind_e register_kind, bit [31:0] bits,
                      bit [31:0] reset_bits);
      kind[addr] = register_kind;
      mask[addr] = bits;
      reset_value[addr] = reset_bits;
    endfunction

    // Registers and staging reset, tables keep their contents
    function void warm_reset();
      foreach (kind[addr]) begin
        value[addr] = reset_value[addr];
      end
      locked = 0;
      for (int master = 0; master < 2; master++) begin
        stage_valid[master] = 0;
        stage_entry[master] = -1;
      end
    endfunction

    function void clear_expected();
      expected_start.delete();
      expected_abort.delete();
      expected_recover.delete();
      expected_irq_clear.delete();
      expected_keyon = 0;
      expected_pops  = 0;
    endfunction

    function bit is_running(int partition);
      return partition < NUM_PARTITIONS && vif.sched_access_status.running[partition];
    endfunction

    function bit [31:0] strobe_mask(bit [3:0] strb);
      bit [31:0] result;
      for (int lane = 0; lane < 4; lane++) begin
        result[8*lane+:8] = {8{strb[lane]}};
      end
      return result;
    endfunction

    // Apply one write and return the expected error
    function bit write(int master, bit [15:0] addr_in, bit [31:0] data, bit [3:0] strb);
      addr_t addr;
      bit [31:0] byte_mask;
      bit [31:0] strobed;
      bit [31:0] merged;
      int partition;
      int entry;
      int part;
      int index;
      bit ok;
      addr = addr_in & 16'hFFFC;
      byte_mask = strobe_mask(strb);
      strobed = data & byte_mask;

      // Table words
      if (addr >= 16'h8000) begin
        partition = (int'(addr) - 'h8000) / 512;
        entry = (int'(addr) / 32) % 16;
        part = (int'(addr) / 4) % 8;
        if (partition >= NUM_PARTITIONS || part >= 5) return 1;
        if (master == MASTER_TAP && locked) return 1;
        if (strb != 4'hF) return 1;
        index = partition * 16 + entry;
        if (part < 4) begin
          if (stage_entry[master] != index) begin
            stage_valid[master] = 0;
            stage_entry[master] = index;
          end
          stage_valid[master][part] = 1;
          stage_data[master][part]  = data;
          return 0;
        end
        ok = (stage_valid[master] == 4'hF) && (stage_entry[master] == index);
        stage_valid[master] = 0;
        if (ok) begin
          shadow[index] = {
            data,
            stage_data[master][3],
            stage_data[master][2],
            stage_data[master][1],
            stage_data[master][0]
          };
        end
        return !ok;
      end

      if (!kind.exists(addr)) return 1;
      if (master == MASTER_TAP && locked) return 1;
      merged = (value[addr] & ~byte_mask) | strobed;
      case (kind[addr])
        KIND_RO: return 1;
        KIND_CFG: begin
          if (locked) return 1;
          if (int'(addr) >= 'h0A0 && int'(addr) < 'h0A0 + 4 * GROUPS) begin
            if (is_running(int'(merged[3:0])) || is_running(int'(value[addr][3:0]))) return 1;
          end
          value[addr] = merged & mask[addr];
        end
        KIND_RW: value[addr] = merged & mask[addr];
        KIND_LOCK: begin
          if (strobed == KEY) locked = 1;
        end
        KIND_W1C: begin
          if (strobed[4:0] != 0) expected_irq_clear.push_back(32'(strobed[4:0]));
        end
        default: begin
          case (addr)
            A_CMD_START:
            if ((strobed & mask_parts()) != 0) expected_start.push_back(strobed & mask_parts());
            A_CMD_ABORT:
            if ((strobed & mask_parts()) != 0) expected_abort.push_back(strobed & mask_parts());
            A_CMD_RECOVER:
            if ((strobed & mask_parts()) != 0) expected_recover.push_back(strobed & mask_parts());
            A_CMD_KEYON: if (strobed[0]) expected_keyon++;
            A_FAILLOG_POP: if (strobed[0]) expected_pops++;
            default: ;
          endcase
        end
      endcase
      return 0;
    endfunction

    function bit [31:0] mask_parts();
      return 32'((64'd1 << NUM_PARTITIONS) - 1);
    endfunction

    // Predict one read, known is 0 for a table word never committed
    function bit read(bit [15:0] addr_in, output bit [31:0] data, output bit known);
      addr_t addr;
      int partition;
      int entry;
      int part;
      int offset;
      bit [31:0] vector;
      addr  = addr_in & 16'hFFFC;
      data  = 0;
      known = 1;
      if (addr >= 16'h8000) begin
        partition = (int'(addr) - 'h8000) / 512;
        entry = (int'(addr) / 32) % 16;
        part = (int'(addr) / 4) % 8;
        if (partition >= NUM_PARTITIONS || part >= 5) return 1;
        if (!shadow.exists(partition * 16 + entry)) begin
          known = 0;
          return 0;
        end
        data = shadow[partition*16+entry][32*part+:32];
        return 0;
      end
      if (!kind.exists(addr)) return 1;
      if (addr >= 16'h1000) begin
        partition = (int'(addr) - 'h1000) / 256;
        offset = int'(addr) % 256;
        if (offset == W_RESULT) begin
          data[3:0] = vif.diag_access_result[partition].result;
          data[4] = vif.diag_access_result[partition].diag_overflow;
          data[31:16] = vif.diag_access_result[partition].fail_bitmap;
          return 0;
        end
        if (offset == W_STATUS) begin
          data[0] = vif.sched_access_status.pending[partition];
          data[1] = vif.sched_access_status.running[partition];
          data[2] = vif.sched_access_status.held[partition];
          data[3] = vif.fabric_access_status[partition].out_of_service;
          data[4] = vif.fabric_access_status[partition].guarded;
          data[5] = vif.fabric_access_status[partition].recovering;
          data[6] = vif.fabric_access_status[partition].faulted;
          return 0;
        end
        data = value[addr];
        return 0;
      end
      case (addr)
        A_ID: data = ID_VALUE;
        A_BUILD:
        data = 32'(NUM_PARTITIONS) | (32'(MAX_CHAIN_LEN) << 8) | (32'(NUM_DOMAINS) << 16) |
            (32'(NUM_CHANNELS) << 20);
        A_CHAINS: data = 32'(NUM_CHAINS);
        A_LOCK: data = 32'(locked);
        A_IRQ_STATUS: data = 32'(vif.diag_access_irq);
        A_PENDING: data = 32'(vif.sched_access_status.pending);
        A_RUNNING: data = 32'(vif.sched_access_status.running);
        A_HELD: data = 32'(vif.sched_access_status.held);
        A_COUNTED: data = {vif.sched_access_status.enforced, vif.sched_access_status.counted};
        A_OUT_OF_SERVICE: begin
          vector = 0;
          for (int index = 0; index < NUM_PARTITIONS; index++) begin
            vector[index] = vif.fabric_access_status[index].out_of_service;
          end
          data = vector;
        end
        A_FAULTED: begin
          vector = 0;
          for (int index = 0; index < NUM_PARTITIONS; index++) begin
            vector[index] = vif.fabric_access_status[index].faulted;
          end
          data = vector;
        end
        A_FAILLOG_STATUS: data = {vif.diag_access_log.dropped, 8'h00, vif.diag_access_log.entries};
        A_FAILLOG_INFO: begin
          data[31] = vif.diag_access_log.not_empty;
          data[30] = vif.diag_access_log.record.kind;
          data[27:24] = 4'(vif.diag_access_log.record.partition);
          data[19:16] = vif.diag_access_log.record.interval;
          data[11:0] = vif.diag_access_log.record.pattern;
        end
        A_FAILLOG_EXP_LO: data = vif.diag_access_log.record.expected[31:0];
        A_FAILLOG_EXP_HI: data = vif.diag_access_log.record.expected[63:32];
        A_FAILLOG_ACT_LO: data = vif.diag_access_log.record.actual[31:0];
        A_FAILLOG_ACT_HI: data = vif.diag_access_log.record.actual[63:32];
        default: begin
          if (kind[addr] == KIND_WO) data = 0;
          else data = value[addr];
        end
      endcase
      return 0;
    endfunction

    // Run configuration words and outcome of a snapshot of one partition
    function void snapshot(int partition, crc32c_ref crc, output bit [31:0] words[$],
                           output blh_snap_status_e status);
      blh_run_cfg_t cfg;
      bit [RUN_CFG_WORDS*32-1:0] flat;
      bit [31:0] run_ctrl;
      bit [31:0] capture;
      bit [31:0] ratio;
      bit [31:0] ate;
      bit [31:0] mask_word;
      bit [31:0] weight_word;
      int intervals;
      int largest;
      int divider;
      int count_code;
      int count;
      int base;
      int group;
      bit [31:0] owner;
      bit bad;
      byte unsigned bytes[$];
      bit [31:0] crc_value;

      run_ctrl = value[a_window(partition, W_RUN_CTRL)];
      capture = value[a_window(partition, W_CAPTURE)];
      ratio = value[a_window(partition, W_RATIO)];
      ate = value[a_window(partition, W_ATE)];

      // Run register words
      cfg = '0;
      cfg.mode = run_ctrl[0];
      cfg.diag_en = run_ctrl[1];
      cfg.diag_first_only = run_ctrl[2];
      cfg.num_intervals_m1 = run_ctrl[7:4];
      cfg.divider_m1 = run_ctrl[10:8];
      cfg.chain_len_m1 = run_ctrl[16+:LEN_W];
      cfg.dead_pre = value[a_window(partition, W_TIMING)][3:0];
      cfg.dead_post = value[a_window(partition, W_TIMING)][7:4];
      cfg.se_depth = value[a_window(partition, W_TIMING)][9:8];
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        cfg.pulses[domain]  = capture[3*domain+:3];
        cfg.stagger[domain] = value[a_window(partition, W_STAGGER)][4*domain+:4];
        cfg.ratio[domain]   = ratio[2*domain+:2];
      end
      cfg.ate_group_base = ate[GROUP_IDX_W-1:0];
      cfg.ate_group_count_log2 = ate[5:4];
      cfg.ate_init_cycles = ate[11:8];
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        mask_word = value[a_window(partition, W_CHAIN_MASK+4*(chain/32))];
        cfg.chain_mask[chain] = mask_word[chain%32];
      end
      for (int group_index = 0; group_index < NUM_CHAINS / 8; group_index++) begin
        weight_word = value[a_window(partition, W_WEIGHT+4*(group_index/8))];
        cfg.weight[group_index] = weight_word[4*(group_index%8)+:4];
      end
      flat = '0;
      flat[RUN_CFG_W-1:0] = cfg;
      words.delete();
      for (int index = 0; index < RUN_CFG_WORDS; index++) begin
        words.push_back(flat[32*index+:32]);
      end

      // Legality
      bad = 0;
      largest = 1;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (ratio[2*domain+:2] == 3) bad = 1;
        else if ((1 << ratio[2*domain+:2]) > largest) largest = 1 << ratio[2*domain+:2];
        if (capture[3*domain+:3] > 4) bad = 1;
      end
      divider = int'(run_ctrl[10:8]) + 1;
      if (divider % largest != 0) bad = 1;
      if (run_ctrl[0]) begin
        count_code = int'(ate[5:4]);
        base = int'(ate[1:0]);
        if (count_code == 3 || (1 << count_code) > GROUPS) begin
          bad = 1;
        end else begin
          count = 1 << count_code;
          if (base % count != 0) bad = 1;
          for (int index = 0; index < count; index++) begin
            group = base + index;
            if (group >= GROUPS) begin
              bad = 1;
            end else begin
              owner = value[a_ate_owner(group)];
              if (!owner[8] || int'(owner[3:0]) != partition) bad = 1;
            end
          end
        end
      end

      // Table copy and CRC
      intervals = int'(run_ctrl[7:4]) + 1;
      for (int entry = 0; entry < intervals; entry++) begin
        crc.append_entry(bytes, shadow[partition*16+entry]);
        active[partition*16+entry] = shadow[partition*16+entry];
      end
      crc_value = crc.compute(bytes);
      if (bad) status = SNAP_CONFIG;
      else if (crc_value != value[a_window(partition, W_EXPECTED_CRC)]) status = SNAP_CRC;
      else status = SNAP_OK;
    endfunction

    // CRC the table of one partition for the current interval count
    function bit [31:0] table_crc(int partition, crc32c_ref crc);
      byte unsigned bytes[$];
      int intervals;
      intervals = int'(value[a_window(partition, W_RUN_CTRL)][7:4]) + 1;
      for (int entry = 0; entry < intervals; entry++) begin
        crc.append_entry(bytes, shadow[partition*16+entry]);
      end
      return crc.compute(bytes);
    endfunction
  endclass

  // APB master with random idle cycles
  class apb_master;
    virtual access_if vif;
    int max_idle;
    int last_waits;

    function new(virtual access_if vif);
      this.vif = vif;
      max_idle = 3;
    endfunction

    task automatic idle_then_setup(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                                   bit no_idle);
      int idle;

      // Start on a falling edge. A caller that wakes on the TAP clock can share
      // a time step with the falling edge of clk, and driving PSEL there races
      // the edge and can skip the setup phase.
      if (vif.clk !== 1'b0) begin
        @(negedge vif.clk);
      end
      idle = no_idle ? 0 : $urandom_range(max_idle, 0);
      repeat (idle) @(negedge vif.clk);
      vif.PSEL = 1;
      vif.PENABLE = 0;
      vif.PWRITE = write;
      vif.PADDR = addr;
      vif.PWDATA = write ? data : $urandom;
      vif.PSTRB = write ? strb : 4'h0;
      vif.PPROT = 3'($urandom);
    endtask

    task automatic finish_transfer(output bit [31:0] data, output bit error);
      @(negedge vif.clk);
      vif.PENABLE = 1;
      last_waits  = 0;
      while (!vif.PREADY) begin
        last_waits++;
        @(negedge vif.clk);
      end
      data  = vif.PRDATA;
      error = vif.PSLVERR;
      @(negedge vif.clk);
      vif.PSEL = 0;
      vif.PENABLE = 0;
    endtask

    task automatic write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, output bit error,
                         input bit no_idle = 0);
      bit [31:0] unused_data;
      idle_then_setup(1, addr, data, strb, no_idle);
      finish_transfer(unused_data, error);
    endtask

    task automatic read(bit [15:0] addr, output bit [31:0] data, output bit error,
                        input bit no_idle = 0);
      idle_then_setup(0, addr, 0, 0, no_idle);
      finish_transfer(data, error);
    endtask
  endclass

  // TAP bit-bang driver
  class tap_driver;
    virtual access_if vif;
    time half_period;

    function new(virtual access_if vif);
      this.vif = vif;
      half_period = 10ns;
    endfunction

    task automatic clock(bit tms, bit tdi, output bit tdo);
      vif.tms = tms;
      vif.tdi = tdi;
      #(half_period);
      tdo = vif.tdo;
      vif.tck = 1;
      #(half_period);
      vif.tck = 0;
    endtask

    task automatic idle(int cycles);
      bit unused_tdo;
      repeat (cycles) clock(0, 0, unused_tdo);
    endtask

    task automatic reset_logic();
      bit unused_tdo;
      repeat (5) clock(1, 0, unused_tdo);
      clock(0, 0, unused_tdo);
    endtask

    task automatic ir_scan(bit [3:0] instruction, output bit [3:0] captured);
      bit unused_tdo;
      clock(1, 0, unused_tdo);
      clock(1, 0, unused_tdo);
      clock(0, 0, unused_tdo);
      clock(0, 0, unused_tdo);
      for (int index = 0; index < 4; index++) begin
        clock(index == 3, instruction[index], captured[index]);
      end
      clock(1, 0, unused_tdo);
      clock(0, 0, unused_tdo);
    endtask

    task automatic dr_scan(bit [63:0] data_in, int length, output bit [63:0] data_out);
      bit unused_tdo;
      data_out = 0;
      clock(1, 0, unused_tdo);
      clock(0, 0, unused_tdo);
      clock(0, 0, unused_tdo);
      for (int index = 0; index < length; index++) begin
        clock(index == length - 1, data_in[index], data_out[index]);
      end
      clock(1, 0, unused_tdo);
      clock(0, 0, unused_tdo);
    endtask

    // Shift out the captured status from Shift-DR with op 0, back to Run-Test/Idle
    task automatic regacc_shift_status(output bit [49:0] status);
      bit tdo;
      for (int index = 0; index < 50; index++) begin
        clock(index == 49, 1'b0, tdo);
        status[index] = tdo;
      end
      clock(1, 0, tdo);
      clock(0, 0, tdo);
    endtask

    // Start one register access, Update-DR sends it
    task automatic regacc_update(bit [1:0] op, bit [15:0] addr, bit [31:0] data,
                                 output bit [49:0] status);
      bit [63:0] shifted;
      dr_scan({14'b0, data, addr, op}, 50, shifted);
      status = shifted[49:0];
    endtask

    // Shift one access and stop in Update-DR, the next rising edge sends it
    task automatic regacc_hold_update(bit [1:0] op, bit [15:0] addr, bit [31:0] data);
      bit [49:0] shift_value;
      bit unused_tdo;
      shift_value = {data, addr, op};
      clock(1, 0, unused_tdo);
      clock(0, 0, unused_tdo);
      clock(0, 0, unused_tdo);
      for (int index = 0; index < 50; index++) begin
        clock(index == 49, shift_value[index], unused_tdo);
      end
      clock(1, 0, unused_tdo);
    endtask

    // Start one access and pulse trst_n a given time after the update edge
    task automatic regacc_update_cut(bit [1:0] op, bit [15:0] addr, bit [31:0] data,
                                     realtime delay);
      regacc_hold_update(op, addr, data);
      vif.tms = 0;
      #(half_period);
      vif.tck = 1;
      #(delay);
      vif.trst_n = 0;
      #(half_period);
      vif.tck = 0;
      vif.trst_n = 1;
    endtask

    // Poll the status until the access is done
    task automatic regacc_wait(output bit [49:0] status);
      bit [63:0] shifted;
      for (int attempt = 0; attempt < 50; attempt++) begin
        idle(4);
        dr_scan(64'b0, 50, shifted);
        status = shifted[49:0];
        if (!status[3]) return;
      end
    endtask

    task automatic write(bit [15:0] addr, bit [31:0] data, output bit error, output bit done);
      bit [49:0] status;
      regacc_update(2'd2, addr, data, status);
      regacc_wait(status);
      error = status[1];
      done  = status[0];
    endtask

    task automatic read(bit [15:0] addr, output bit [31:0] data, output bit error, output bit done);
      bit [49:0] status;
      regacc_update(2'd1, addr, 0, status);
      regacc_wait(status);
      error = status[1];
      done  = status[0];
      data  = status[49:18];
    endtask
  endclass

  // Environment and tests
  class access_env;
    virtual access_if vif;
    access_model model;
    apb_master apb;
    tap_driver tap;
    crc32c_ref crc;
    int errors;
    int checks;
    bit stop_at_error;
    longint cycle;

    // Monitored outputs
    bit [31:0] seen_start[$];
    bit [31:0] seen_abort[$];
    bit [31:0] seen_recover[$];
    int seen_keyon;
    int seen_pops;
    bit [31:0] seen_irq_clear[$];
    blh_snap_word_t seen_words[$];
    longint seen_word_cycle[$];
    blh_snap_rsp_t seen_rsp[$];
    longint seen_rsp_cycle[$];
    blh_table_rsp_t seen_table_rsp[$];
    longint seen_table_rsp_cycle[$];
    int table_requests_open;
    int same_cycle_grants;
    longint last_tap_grant_cycle;
    longint last_apb_grant_cycle;

    function new(virtual access_if vif, int unsigned seed);
      this.vif = vif;
      void'($urandom(seed));
      model = new(vif);
      apb = new(vif);
      tap = new(vif);
      crc = new();
      errors = 0;
      checks = 0;
      stop_at_error = $test$plusargs("stop_at_error");
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) begin
        errors++;
        $display("ERROR @%0t: %s", $time, message);

        // End the run here when asked, because a failed check already fails the test
        if (stop_at_error) begin
          $display("FAIL: access unit testbench");
          $fatal(1, "stopped at the first failed check");
        end
      end
    endfunction

    // Record every output pulse once per cycle
    task automatic count_cycles();
      forever begin
        @(posedge vif.clk);
        if (vif.probe_apb_grant && vif.probe_tap_grant) same_cycle_grants++;
        if (vif.probe_tap_grant) last_tap_grant_cycle = cycle;
        if (vif.probe_apb_grant) last_apb_grant_cycle = cycle;
        cycle++;

        // Match every table reply to an accepted request, and drop what a reset cleared
        if (!vif.rst_n || !vif.por_n) begin
          table_requests_open = 0;
        end else begin
          if (vif.access_fabric_table_rsp.valid) begin
            check(table_requests_open > 0, $sformatf(
                  "table reply for %0d.%0d without an accepted request",
                  vif.access_fabric_table_rsp.partition, vif.access_fabric_table_rsp.entry));
            if (table_requests_open > 0) table_requests_open--;
          end
          if (vif.access_fabric_table_credit) begin
            table_requests_open++;
          end
        end
      end
    endtask

    task automatic monitor();
      forever begin
        @(negedge vif.clk);
        if (vif.access_sched_cmd.start != 0) seen_start.push_back(32'(vif.access_sched_cmd.start));
        if (vif.access_sched_cmd.abort_run != 0)
          seen_abort.push_back(32'(vif.access_sched_cmd.abort_run));
        if (vif.access_sched_cmd.recover != 0)
          seen_recover.push_back(32'(vif.access_sched_cmd.recover));
        if (vif.access_sched_cmd.keyon) seen_keyon++;
        if (vif.access_diag_log_pop) seen_pops++;
        if (vif.access_diag_irq_clear != 0)
          seen_irq_clear.push_back(32'(vif.access_diag_irq_clear));
        // Keep the run words in index order, as the slice stores each by its
        // index whatever order they arrive in
        if (vif.access_fabric_snap_word.valid) begin
          int place;
          place = seen_words.size();
          while (place > 0 && seen_words[place-1].index > vif.access_fabric_snap_word.index) begin
            place--;
          end
          seen_words.insert(place, vif.access_fabric_snap_word);
          seen_word_cycle.push_back(cycle);
        end
        if (vif.access_sched_snap_rsp.valid) begin
          seen_rsp.push_back(vif.access_sched_snap_rsp);
          seen_rsp_cycle.push_back(cycle);
        end
        if (vif.access_fabric_table_rsp.valid) begin
          seen_table_rsp.push_back(vif.access_fabric_table_rsp);
          seen_table_rsp_cycle.push_back(cycle);
        end

      end
    endtask

    function void clear_seen();
      seen_start.delete();
      seen_abort.delete();
      seen_recover.delete();
      seen_irq_clear.delete();
      seen_keyon = 0;
      seen_pops  = 0;
      model.clear_expected();
    endfunction

    // Compare expected and seen pulses
    function void check_pulses(string label);
      check(seen_start == model.expected_start, $sformatf("%s: CMD_START pulses", label));
      check(seen_abort == model.expected_abort, $sformatf("%s: CMD_ABORT pulses", label));
      check(seen_recover == model.expected_recover, $sformatf("%s: CMD_RECOVER pulses", label));
      check(seen_keyon == model.expected_keyon, $sformatf(
            "%s: CMD_KEYON pulses %0d, expected %0d", label, seen_keyon, model.expected_keyon));
      check(seen_pops == model.expected_pops, $sformatf(
            "%s: FAILLOG_POP pulses %0d, expected %0d", label, seen_pops, model.expected_pops));
      check(seen_irq_clear == model.expected_irq_clear, $sformatf(
            "%s: IRQ_STATUS clear pulses", label));
      clear_seen();
    endfunction

    // Compare the live settings with the model
    function void check_outputs(string label);
      bit [31:0] owner;
      bit owner_enabled;
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        check(vif.access_sched_cfg.cost[partition] == model.value[a_part_cost(partition
              )][7:0] && vif.access_sched_cfg.prio[partition] == model.value[a_part_cost(partition
              )][9:8], $sformatf("%s: cost and priority of partition %0d", label, partition));
      end
      check(32'(vif.access_sched_cfg.keyon_mask) == model.value[A_KEYON_MASK], $sformatf(
            "%s: keyon mask", label));
      check(32'(vif.access_sched_cfg.periodic_mask) == model.value[A_PERIODIC_MASK], $sformatf(
            "%s: periodic mask", label));
      check(32'(vif.access_sched_cfg.update_mask) == model.value[A_UPDATE_MASK], $sformatf(
            "%s: update mask", label));
      check(vif.access_sched_cfg.timer_period == model.value[A_TIMER_PERIOD], $sformatf(
            "%s: timer period", label));
      check(vif.access_sched_cfg.hold_limit == model.value[A_HOLD_LIMIT], $sformatf(
            "%s: hold limit", label));
      check(32'(vif.access_sched_cfg.budget) == model.value[A_BUDGET], $sformatf("%s: budget", label
            ));
      check(32'(vif.access_fabric_glb_cfg.quiesce_timeout) == model.value[A_QUIESCE_TIMEOUT],
            $sformatf("%s: quiesce timeout", label));
      check(32'(vif.access_fabric_glb_cfg.reset_timeout) == model.value[A_RESET_TIMEOUT], $sformatf(
            "%s: reset timeout", label));
      check(32'(vif.access_fabric_glb_cfg.log_stall_limit) == model.value[A_LOG_STALL_LIMIT],
            $sformatf("%s: log stall limit", label));
      check(32'(vif.access_fabric_glb_cfg.rerun_limit) == model.value[A_RERUN_LIMIT], $sformatf(
            "%s: rerun limit", label));
      check(32'(vif.access_diag_irq_enable) == model.value[A_IRQ_ENABLE], $sformatf(
            "%s: irq enable", label));
      for (int group = 0; group < GROUPS; group++) begin
        owner = model.value[a_ate_owner(group)];
        owner_enabled = owner[8] && int'(owner[3:0]) < NUM_PARTITIONS;
        check(
            vif.access_fabric_ate_owner[group].enable == owner_enabled &&
                  (!owner_enabled ||
                   32'(vif.access_fabric_ate_owner[group].partition) == 32'(owner[3:0])),
            $sformatf("%s: ATE owner %0d", label, group));
      end
    endfunction

    // Random values on the status inputs
    function void randomize_status();
      blh_sched_status_t sched;
      blh_slice_status_t slice;
      blh_log_status_t   log_status;
      blh_part_result_t  result;
      sched = '0;
      for (int index = 0; index < $bits(sched); index += 32) begin
        sched = sched | (($bits(sched))'($urandom) << index);
      end
      vif.sched_access_status = sched;
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        slice = '0;
        slice.out_of_service = 1'($urandom);
        slice.guarded = 1'($urandom);
        slice.recovering = 1'($urandom);
        slice.faulted = 1'($urandom);
        slice.busy = 1'($urandom);
        vif.fabric_access_status[partition] = slice;
        result = '0;
        result.result = blh_result_e'(4'($urandom));
        result.diag_overflow = 1'($urandom);
        result.fail_bitmap = 16'($urandom);
        vif.diag_access_result[partition] = result;
      end
      log_status = '0;
      log_status.not_empty = 1'($urandom);
      log_status.record.kind = blh_record_kind_e'(1'($urandom));
      log_status.record.partition = PART_W'($urandom);
      log_status.record.interval = 4'($urandom);
      log_status.record.pattern = 12'($urandom);
      log_status.record.expected = {$urandom, $urandom};
      log_status.record.actual = {$urandom, $urandom};
      log_status.entries = 8'($urandom_range(16, 0));
      log_status.dropped = 16'($urandom);
      vif.diag_access_log = log_status;
      vif.diag_access_irq = blh_irq_t'(5'($urandom));
    endfunction

    function void clear_running();
      vif.sched_access_status.running = '0;
    endfunction

    // APB access checked against the model
    task automatic apb_write_checked(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, string label,
                                     input bit no_idle = 0);
      bit error;
      bit expected;
      apb.write(addr, data, strb, error, no_idle);
      expected = model.write(MASTER_APB, addr, data, strb);
      check(error == expected, $sformatf(
            "%s: APB write %h data %h strb %b PSLVERR %0d expected %0d",
            label,
            addr,
            data,
            strb,
            error,
            expected
            ));
    endtask

    task automatic apb_read_checked(bit [15:0] addr, string label, input bit no_idle = 0);
      bit [31:0] data;
      bit [31:0] expected_data;
      bit error;
      bit expected_error;
      bit known;
      apb.read(addr, data, error, no_idle);
      expected_error = model.read(addr, expected_data, known);
      check(error == expected_error, $sformatf(
            "%s: APB read %h PSLVERR %0d expected %0d", label, addr, error, expected_error));
      if (known && !expected_error) begin
        check(data == expected_data, $sformatf(
              "%s: APB read %h data %h expected %h", label, addr, data, expected_data));
      end
    endtask

    task automatic tap_write_checked(bit [15:0] addr, bit [31:0] data, string label);
      bit error;
      bit done;
      bit expected;
      tap.write(addr, data, error, done);
      expected = model.write(MASTER_TAP, addr, data, 4'hF);
      check(done, $sformatf("%s: TAP write %h not done", label, addr));
      check(error == expected, $sformatf(
            "%s: TAP write %h error %0d expected %0d", label, addr, error, expected));
    endtask

    task automatic tap_read_checked(bit [15:0] addr, string label);
      bit [31:0] data;
      bit [31:0] expected_data;
      bit error;
      bit done;
      bit expected_error;
      bit known;
      tap.read(addr, data, error, done);
      expected_error = model.read(addr, expected_data, known);
      check(done, $sformatf("%s: TAP read %h not done", label, addr));
      check(error == expected_error, $sformatf(
            "%s: TAP read %h error %0d expected %0d", label, addr, error, expected_error));
      if (known && !expected_error) begin
        check(data == expected_data, $sformatf(
              "%s: TAP read %h data %h expected %h", label, addr, data, expected_data));
      end
    endtask

    // Every mapped address and a few unmapped ones
    function void address_list(ref bit [15:0] list[$], input bit with_tables);
      list.delete();
      foreach (model.kind[addr]) list.push_back(16'(addr));
      list.push_back(16'h00C);
      list.push_back(16'h02C);
      list.push_back(16'h05C);
      list.push_back(16'h0FC);
      list.push_back(16'h0A0 + 16'(4 * GROUPS));
      list.push_back(a_window(0, 'h1C));
      list.push_back(a_window(0, 'h3C));
      list.push_back(a_window(0, W_CHAIN_MASK + NUM_CHAINS / 8));
      list.push_back(a_window(0, W_WEIGHT + NUM_CHAINS / 16));
      list.push_back(16'h1000 + 16'(256 * NUM_PARTITIONS));
      list.push_back(16'h2000);
      list.push_back(16'h7FFC);
      if (with_tables) begin
        list.push_back(a_table(0, 3, 5));
        list.push_back(16'h8000 + 16'(512 * NUM_PARTITIONS));
      end
    endfunction

    // Program one table entry from APB
    task automatic apb_commit_entry(int partition, int entry, bit [ENTRY_BITS-1:0] data,
                                    string label);
      for (int part = 0; part < 5; part++) begin
        apb_write_checked(a_table(partition, entry, part), data[32*part+:32], 4'hF, label);
      end
    endtask

    function bit [ENTRY_BITS-1:0] random_entry();
      return {$urandom, $urandom, $urandom, $urandom, $urandom};
    endfunction

    // Program a legal BIST configuration and a matching CRC
    task automatic program_partition(int partition, int intervals, string label);
      bit [31:0] run_ctrl;
      for (int entry = 0; entry < intervals; entry++) begin
        apb_commit_entry(partition, entry, random_entry(), label);
      end
      run_ctrl = 32'(intervals - 1) << 4;
      run_ctrl |= 32'($urandom_range(7, 0)) << 8;
      run_ctrl |= 32'($urandom_range(MAX_CHAIN_LEN - 1, 0)) << 16;
      run_ctrl |= 32'($urandom_range(3, 0)) << 1;
      apb_write_checked(a_window(partition, W_RUN_CTRL), run_ctrl, 4'hF, label);
      apb_write_checked(a_window(partition, W_RATIO), 0, 4'hF, label);
      apb_write_checked(a_window(partition, W_TIMING), $urandom, 4'hF, label);
      apb_write_checked(a_window(partition, W_CAPTURE), 0, 4'hF, label);
      apb_write_checked(a_window(partition, W_STAGGER), $urandom, 4'hF, label);
      apb_write_checked(a_window(partition, W_ATE), $urandom, 4'hF, label);
      for (int word = 0; word < NUM_CHAINS / 32; word++) begin
        apb_write_checked(a_window(partition, W_CHAIN_MASK + 4 * word), $urandom, 4'hF, label);
      end
      for (int word = 0; word < NUM_CHAINS / 64; word++) begin
        apb_write_checked(a_window(partition, W_WEIGHT + 4 * word), $urandom, 4'hF, label);
      end
      apb_write_checked(a_window(partition, W_EXPECTED_CRC), model.table_crc(partition, crc), 4'hF,
                        label);
    endtask

    // Request a snapshot and wait for its response
    task automatic snapshot_request(int partition, output longint accept_cycle);
      vif.sched_access_snap_req.valid = 1;
      vif.sched_access_snap_req.partition = PART_W'(partition);
      while (!vif.access_sched_snap_taken) @(negedge vif.clk);
      accept_cycle = cycle;
      @(negedge vif.clk);
      vif.sched_access_snap_req = '0;
    endtask

    task automatic snapshot_wait(int count);
      int guard;
      guard = 0;
      while (seen_rsp.size() < count && guard < 2000) begin
        @(negedge vif.clk);
        guard++;
      end
    endtask

    // Check that the snapshot sent the words from before a write, and that
    // the write landed only after the last word
    function void check_snapshot_kept(string what, int round, bit [31:0] words[$],
                                      longint write_cycle, string writer);
      foreach (seen_words[index]) begin
        if (index < words.size()) begin
          check(seen_words[index].data == words[index], $sformatf(
                "%s %0d: word %0d holds the value before the write", what, round, index));
        end
      end
      if (seen_word_cycle.size() > 0) begin
        check(write_cycle > seen_word_cycle[$], $sformatf(
              "%s %0d: %s waited for the snapshot", what, round, writer));
      end
    endfunction

    // Check one snapshot against the model
    task automatic snapshot_checked(int partition, string label, output blh_snap_status_e status);
      bit [31:0] words[$];
      blh_snap_status_e expected;
      longint accept_cycle;
      seen_words.delete();
      seen_word_cycle.delete();
      seen_rsp.delete();
      seen_rsp_cycle.delete();
      model.snapshot(partition, crc, words, expected);
      snapshot_request(partition, accept_cycle);
      snapshot_wait(1);
      check(seen_rsp.size() == 1, $sformatf("%s: one snapshot response", label));
      status = SNAP_CANCELLED;
      if (seen_rsp.size() == 1) begin
        status = seen_rsp[0].status;
        check(seen_rsp[0].partition == PART_W'(partition), $sformatf("%s: response partition", label
              ));
        check(
            seen_rsp[0].status == expected, $sformatf(
            "%s: snapshot status %s expected %s", label, seen_rsp[0].status.name(), expected.name()
            ));
        if (seen_word_cycle.size() > 0) begin
          check(seen_rsp_cycle[0] > seen_word_cycle[$], $sformatf(
                "%s: response after the last word", label));
        end
      end
      check(seen_words.size() == RUN_CFG_WORDS, $sformatf(
            "%s: %0d snapshot words, expected %0d", label, seen_words.size(), RUN_CFG_WORDS));
      foreach (seen_words[index]) begin
        if (index < words.size()) begin
          check(
              seen_words[index].partition == PART_W'(partition) &&
                    int'(seen_words[index].index) == index &&
                    seen_words[index].data == words[index],
              $sformatf(
              "%s: snapshot word %0d data %h expected %h",
              label,
              index,
              seen_words[index].data,
              words[index]
              ));
        end
      end
    endtask

    // Read one active entry through the prefetch port
    task automatic prefetch_checked(int partition, int entry, string label);
      longint accept_cycle;
      seen_table_rsp.delete();
      seen_table_rsp_cycle.delete();
      vif.fabric_access_table_req.valid = 1;
      vif.fabric_access_table_req.partition = PART_W'(partition);
      vif.fabric_access_table_req.entry = 4'(entry);
      @(negedge vif.clk);
      vif.fabric_access_table_req = '0;
      while (!vif.access_fabric_table_credit) @(negedge vif.clk);
      accept_cycle = cycle;
      repeat (3) @(negedge vif.clk);
      check(seen_table_rsp.size() == 1, $sformatf("%s: one prefetch reply", label));
      if (seen_table_rsp.size() == 1) begin
        check(seen_table_rsp_cycle[0] == accept_cycle + 1, $sformatf(
              "%s: prefetch latency %0d", label, seen_table_rsp_cycle[0] - accept_cycle));
        check(seen_table_rsp[0].data == model.active[partition*16+entry], $sformatf(
              "%s: prefetch data of %0d.%0d", label, partition, entry));
        check(
            seen_table_rsp[0].partition == PART_W'(partition) &&
                  seen_table_rsp[0].entry == 4'(entry),
            $sformatf("%s: prefetch tags", label));
      end
    endtask

    // Warm reset as the reset sequencer gives it
    task automatic warm_reset(int hold_cycles);
      vif.guard_freeze = 1;
      repeat (FREEZE_TO_RESET) @(negedge vif.clk);
      vif.rst_n = 0;
      model.warm_reset();
      repeat (hold_cycles) @(negedge vif.clk);
      vif.rst_n = 1;
      repeat (RESET_TO_THAW) @(negedge vif.clk);
      vif.guard_freeze = 0;
    endtask

    task automatic initial_reset();
      vif.PSEL = 0;
      vif.PENABLE = 0;
      vif.PWRITE = 0;
      vif.PADDR = 0;
      vif.PWDATA = 0;
      vif.PSTRB = 0;
      vif.PPROT = 0;
      vif.tck = 0;
      vif.tms = 1;
      vif.tdi = 0;
      vif.guard_freeze = 1;

      // Give every reset a falling edge, because a reset that is low from
      // time zero has none and leaves the asynchronously reset flops at their
      // random start values until their clock runs. tck stays stopped.
      vif.trst_n = 1;
      vif.por_n = 1;
      vif.rst_n = 1;
      #1ps;
      vif.trst_n = 0;
      vif.por_n = 0;
      vif.rst_n = 0;
      vif.sched_access_snap_req = '0;
      vif.fabric_access_table_req = '0;
      randomize_status();
      clear_running();
      repeat (5) @(negedge vif.clk);
      vif.trst_n = 1;
      vif.por_n  = 1;
      vif.rst_n  = 1;
      repeat (4) @(negedge vif.clk);
      vif.guard_freeze = 0;
      @(negedge vif.clk);
    endtask

    // Reset values of every mapped register
    task automatic test_reset_values();
      bit [15:0] list[$];
      $display("[access] reset values");
      address_list(list, 0);
      foreach (list[index]) apb_read_checked(list[index], "reset values");
      check_outputs("reset values");
    endtask

    // Random APB traffic over the whole map
    task automatic test_random_apb(int count);
      bit [15:0] list [$];
      bit [15:0] addr;
      bit [ 3:0] strb;
      $display("[access] random APB traffic, %0d accesses", count);
      address_list(list, 1);
      clear_seen();
      for (int index = 0; index < count; index++) begin
        if (index % 64 == 0) begin
          randomize_status();
        end
        addr = list[$urandom_range(list.size()-1, 0)] | 16'($urandom_range(3, 0));
        if ($urandom_range(3, 0) == 0) begin
          addr = a_table($urandom_range(NUM_PARTITIONS - 1, 0), $urandom_range(15, 0),
                         $urandom_range(4, 0));
        end
        strb = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
        if ($urandom_range(1, 0) == 0) begin
          apb_write_checked(addr, $urandom, strb, "random");
          check(apb.last_waits == 1, $sformatf("random: write waits %0d", apb.last_waits));
        end else begin
          apb_read_checked(addr, "random");
          check(apb.last_waits == 2, $sformatf("random: read waits %0d", apb.last_waits));
        end
      end
      repeat (4) @(negedge vif.clk);
      check_pulses("random");
      check_outputs("random");
      clear_running();
    endtask

    // TAP instructions and register access
    task automatic test_tap_basic();
      bit [3:0] captured;
      bit [63:0] shifted;
      bit [63:0] pattern;
      bit [15:0] list[$];
      $display("[access] TAP IDCODE, BYPASS and REGACC");
      tap.reset_logic();
      tap.dr_scan(64'h0, 32, shifted);
      check(shifted[31:0] == IDCODE_VALUE, $sformatf("IDCODE after reset %h", shifted[31:0]));
      tap.ir_scan(4'b0001, captured);
      check(captured == 4'b0001, $sformatf("IR capture %b", captured));
      tap.dr_scan(64'h0, 32, shifted);
      check(shifted[31:0] == IDCODE_VALUE, "IDCODE instruction");

      // BYPASS delays by one bit, also for unused codes
      for (int index = 0; index < 3; index++) begin
        tap.ir_scan(index == 0 ? 4'b1111 : (index == 1 ? 4'b0000 : 4'b0101), captured);
        pattern = {$urandom, $urandom};
        tap.dr_scan(pattern, 33, shifted);
        check(shifted[32:1] == pattern[31:0] && shifted[0] == 1'b0, $sformatf(
              "BYPASS through code %0d", index));
      end

      // Register access
      tap.ir_scan(4'b1000, captured);
      tap_read_checked(A_ID, "TAP");
      tap_read_checked(A_BUILD, "TAP");
      tap_write_checked(A_UPDATE_MASK, $urandom, "TAP");
      tap_read_checked(A_UPDATE_MASK, "TAP");
      tap_write_checked(A_BUDGET, $urandom, "TAP");
      tap_read_checked(A_BUDGET, "TAP");
      tap_write_checked(a_window(NUM_PARTITIONS - 1, W_RUN_CTRL), $urandom, "TAP");
      tap_read_checked(a_window(NUM_PARTITIONS - 1, W_RUN_CTRL), "TAP");
      tap_write_checked(A_ID, $urandom, "TAP read-only");
      tap_read_checked(16'h00C, "TAP unmapped");
      tap_write_checked(16'h2000, $urandom, "TAP unmapped");
      for (int part = 0; part < 5; part++) begin
        tap_write_checked(a_table(1, 2, part), $urandom, "TAP table");
      end
      for (int part = 0; part < 5; part++) begin
        tap_read_checked(a_table(1, 2, part), "TAP table");
        apb_read_checked(a_table(1, 2, part), "TAP table by APB");
      end
      clear_seen();
      tap_write_checked(A_CMD_START, $urandom, "TAP command");
      tap_write_checked(A_IRQ_STATUS, 32'h1F, "TAP W1C");
      tap_write_checked(A_FAILLOG_POP, 1, "TAP pop");
      repeat (4) @(negedge vif.clk);
      check_pulses("TAP pulses");
      address_list(list, 0);
      for (int index = 0; index < 12; index++) begin
        tap_read_checked(list[$urandom_range(list.size()-1, 0)], "TAP random read");
      end
      check_outputs("TAP");
    endtask

    // Wait up to 5000 cycles for the TAP request to reach the core side, at
    // the synchronizer's first flop or where the core takes it
    task automatic wait_tap_request(bit at_first_flop);
      for (int guard = 0; guard < 5000; guard++) begin
        if (at_first_flop ? vif.probe_req_first : vif.probe_req_clk) return;
        @(negedge vif.clk);
      end
    endtask

    // Start an APB write in the cycle that puts it next to the TAP access
    task automatic apb_write_aligned(bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                                     output bit error);
      wait_tap_request(0);
      apb.write(addr, data, strb, error, 1);
    endtask

    // TAP update and aligned APB write in one cycle
    task automatic same_cycle_write(bit [15:0] apb_addr, bit [31:0] apb_data, bit [3:0] apb_strb,
                                    bit [15:0] tap_addr, bit [31:0] tap_data, output bit apb_error,
                                    output bit tap_error, input bit expect_same_cycle = 1);
      bit [49:0] status;
      int grants_before;
      grants_before = same_cycle_grants;
      fork
        begin
          tap.regacc_update(2'd2, tap_addr, tap_data, status);
          tap.regacc_wait(status);
          tap_error = status[1];
        end
        apb_write_aligned(apb_addr, apb_data, apb_strb, apb_error);
      join
      if (expect_same_cycle) begin
        check(same_cycle_grants == grants_before + 1, "APB and TAP granted in one cycle");
      end else begin
        check(same_cycle_grants == grants_before,
              "two writes to one RAM port are granted one after the other");
      end
    endtask

    // Both masters write one register in one cycle
    task automatic test_same_cycle();
      bit apb_error;
      bit tap_error;
      bit [31:0] apb_data;
      bit [31:0] tap_data;
      bit [31:0] part_mask;
      bit expected;
      $display("[access] APB and TAP writes in one cycle");
      part_mask = 32'((64'd1 << NUM_PARTITIONS) - 1);
      clear_seen();
      for (int round = 0; round < 4; round++) begin
        apb_data = $urandom;
        tap_data = $urandom;
        same_cycle_write(A_UPDATE_MASK, apb_data, round == 3 ? 4'b0011 : 4'hF, A_UPDATE_MASK,
                         tap_data, apb_error, tap_error);
        expected = model.write(MASTER_APB, A_UPDATE_MASK, apb_data, round == 3 ? 4'b0011 : 4'hF);
        check(apb_error == expected, "same cycle: APB error");
        expected = model.write(MASTER_TAP, A_UPDATE_MASK, tap_data, 4'hF);
        check(tap_error == expected, "same cycle: TAP error");
        apb_read_checked(A_UPDATE_MASK, "same cycle: TAP value remains");
        apb_read_checked(A_UPDATE_MASK, "same cycle: TAP value remains");
      end

      // Same window word, full and partial APB strobes, then two different words
      same_cycle_write(a_window(0, W_TIMING), 32'h5A, 4'hF, a_window(0, W_TIMING), 32'hA5,
                       apb_error, tap_error, 0);
      void'(model.write(MASTER_APB, a_window(0, W_TIMING), 32'h5A, 4'hF));
      void'(model.write(MASTER_TAP, a_window(0, W_TIMING), 32'hA5, 4'hF));
      check(!apb_error && !tap_error, "same cycle: TIMING accepted from both");
      apb_read_checked(a_window(0, W_TIMING), "same cycle: TIMING holds the TAP value");
      for (int round = 0; round < 4; round++) begin
        apb_data = $urandom;
        tap_data = $urandom;
        same_cycle_write(a_window(0, W_CHAIN_MASK), apb_data, 4'(1 << round),
                         a_window(0, W_CHAIN_MASK), tap_data, apb_error, tap_error, 0);
        void'(model.write(MASTER_APB, a_window(0, W_CHAIN_MASK), apb_data, 4'(1 << round)));
        void'(model.write(MASTER_TAP, a_window(0, W_CHAIN_MASK), tap_data, 4'hF));
        check(!apb_error && !tap_error, "same cycle: partial-strobe mask word accepted");
        apb_read_checked(a_window(0, W_CHAIN_MASK), "same cycle: mask word holds the TAP value");
      end
      apb_data = $urandom;
      tap_data = $urandom;
      same_cycle_write(a_window(NUM_PARTITIONS - 1, W_CHAIN_MASK), apb_data, 4'b0110,
                       a_window(0, W_WEIGHT), tap_data, apb_error, tap_error, 0);
      void'(model.write(MASTER_APB, a_window(NUM_PARTITIONS - 1, W_CHAIN_MASK), apb_data,
                        4'b0110));
      void'(model.write(MASTER_TAP, a_window(0, W_WEIGHT), tap_data, 4'hF));
      apb_read_checked(a_window(NUM_PARTITIONS - 1, W_CHAIN_MASK), "same cycle: merged word");
      apb_read_checked(a_window(0, W_WEIGHT), "same cycle: other word");

      // A window write beside a global write lands in the same cycle
      apb_data = $urandom;
      tap_data = $urandom & part_mask;
      same_cycle_write(a_window(0, W_STAGGER), apb_data, 4'b1001, A_UPDATE_MASK, tap_data,
                       apb_error, tap_error);
      void'(model.write(MASTER_APB, a_window(0, W_STAGGER), apb_data, 4'b1001));
      void'(model.write(MASTER_TAP, A_UPDATE_MASK, tap_data, 4'hF));
      apb_read_checked(a_window(0, W_STAGGER), "same cycle: merged word beside a global");
      apb_read_checked(A_UPDATE_MASK, "same cycle: global beside a merged word");

      // Commands from both take effect in the one pulse
      apb_data = $urandom & part_mask;
      tap_data = $urandom & part_mask;
      same_cycle_write(A_CMD_ABORT, apb_data, 4'hF, A_CMD_ABORT, tap_data, apb_error, tap_error);
      repeat (4) @(negedge vif.clk);
      check(seen_abort.size() == 1 && seen_abort[0] == (apb_data | tap_data), $sformatf(
            "same cycle: one abort pulse with both masks"));
      same_cycle_write(A_FAILLOG_POP, 1, 4'hF, A_FAILLOG_POP, 1, apb_error, tap_error);
      repeat (4) @(negedge vif.clk);
      check(seen_pops == 2, $sformatf("same cycle: two pops, saw %0d", seen_pops));
      clear_seen();
    endtask

    // Interleaved part-writes of the two masters to different entries
    task automatic test_table_interleave();
      bit [ENTRY_BITS-1:0] apb_entry;
      bit [ENTRY_BITS-1:0] tap_entry;
      bit apb_error;
      bit tap_error;
      bit expected;
      $display("[access] interleaved APB and TAP table part-writes");
      apb_entry = random_entry();
      tap_entry = random_entry();
      for (int part = 0; part < 4; part++) begin
        apb_write_checked(a_table(0, 5, part), apb_entry[32*part+:32], 4'hF, "interleave");
        tap_write_checked(a_table(NUM_PARTITIONS - 1, 6, part), tap_entry[32*part+:32],
                          "interleave");
      end
      tap_write_checked(a_table(NUM_PARTITIONS - 1, 6, 4), tap_entry[159:128], "interleave");
      apb_write_checked(a_table(0, 5, 4), apb_entry[159:128], 4'hF, "interleave");
      for (int part = 0; part < 5; part++) begin
        apb_read_checked(a_table(0, 5, part), "interleave read back");
        tap_read_checked(a_table(NUM_PARTITIONS - 1, 6, part), "interleave read back");
      end

      // Part-writes in the same cycle
      apb_entry = random_entry();
      tap_entry = random_entry();
      for (int part = 0; part < 5; part++) begin
        same_cycle_write(a_table(1, 7, part), apb_entry[32*part+:32], 4'hF, a_table(2, 8, part),
                         tap_entry[32*part+:32], apb_error, tap_error, part < 4);
        expected = model.write(MASTER_APB, a_table(1, 7, part), apb_entry[32*part+:32], 4'hF);
        check(apb_error == expected, $sformatf("same-cycle part %0d: APB error", part));
        expected = model.write(MASTER_TAP, a_table(2, 8, part), tap_entry[32*part+:32], 4'hF);
        check(tap_error == expected, $sformatf("same-cycle part %0d: TAP error", part));
      end
      for (int part = 0; part < 5; part++) begin
        apb_read_checked(a_table(1, 7, part), "same-cycle parts read back");
        apb_read_checked(a_table(2, 8, part), "same-cycle parts read back");
      end

      // A commit without its own staged parts is refused
      apb_entry = random_entry();
      for (int part = 0; part < 4; part++) begin
        apb_write_checked(a_table(0, 9, part), apb_entry[32*part+:32], 4'hF, "mismatch");
      end
      tap_write_checked(a_table(0, 9, 4), $urandom, "mismatch: TAP commit refused");
      apb_write_checked(a_table(0, 9, 4), apb_entry[159:128], 4'hF, "mismatch: APB commit");
      for (int part = 0; part < 4; part++) begin
        apb_write_checked(a_table(0, 10, part), apb_entry[32*part+:32], 4'hF, "mismatch");
      end
      apb_write_checked(a_table(0, 11, 4), $urandom, 4'hF, "mismatch: other entry refused");
      apb_write_checked(a_table(0, 10, 4), $urandom, 4'hF, "mismatch: staging emptied");
      for (int part = 0; part < 5; part++) begin
        apb_read_checked(a_table(0, 9, part), "mismatch read back");
      end

      // A part for another entry discards the staged parts
      apb_write_checked(a_table(0, 12, 0), $urandom, 4'hF, "discard");
      apb_write_checked(a_table(0, 12, 1), $urandom, 4'hF, "discard");
      apb_write_checked(a_table(0, 13, 2), $urandom, 4'hF, "discard");
      apb_write_checked(a_table(0, 12, 2), $urandom, 4'hF, "discard");
      apb_write_checked(a_table(0, 12, 3), $urandom, 4'hF, "discard");
      apb_write_checked(a_table(0, 12, 4), $urandom, 4'hF, "discard: commit refused");
    endtask

    // Table writes need every strobe
    task automatic test_partial_strobe();
      bit [ENTRY_BITS-1:0] entry;
      $display("[access] partial-strobe table writes");
      entry = random_entry();
      for (int part = 0; part < 4; part++) begin
        apb_write_checked(a_table(3 % NUM_PARTITIONS, 1, part), entry[32*part+:32], 4'hF,
                          "partial strobe");
      end
      apb_write_checked(a_table(3 % NUM_PARTITIONS, 1, 0), $urandom, 4'b0111,
                        "partial strobe refused");
      apb_write_checked(a_table(3 % NUM_PARTITIONS, 1, 4), $urandom, 4'b1110,
                        "partial commit refused");
      apb_write_checked(a_table(3 % NUM_PARTITIONS, 1, 4), entry[159:128], 4'hF,
                        "commit after refusals");
      for (int part = 0; part < 5; part++) begin
        apb_read_checked(a_table(3 % NUM_PARTITIONS, 1, part), "partial strobe read back");
      end
    endtask

    // CRC pass and fail, and the active table behind them
    task automatic test_snapshot_crc();
      byte unsigned check_bytes[$];
      blh_snap_status_e status;
      int partition;
      int intervals;
      $display("[access] snapshot CRC pass and fail");
      check_bytes.delete();
      for (int index = 0; index < 9; index++) check_bytes.push_back(8'h31 + 8'(index));
      check(crc.compute(check_bytes) == 32'hE306_9283, "reference CRC-32C check value");
      for (int round = 0; round < 6; round++) begin
        partition = (round == 0) ? 0 : $urandom_range(NUM_PARTITIONS - 1, 0);
        intervals = (round == 0) ? 16 : $urandom_range(16, 1);
        program_partition(partition, intervals, "CRC");
        snapshot_checked(partition, "CRC pass", status);
        check(status == SNAP_OK, "CRC pass status");
        for (int entry = 0; entry < intervals; entry++) begin
          prefetch_checked(partition, entry, "active table");
        end
        apb_write_checked(a_window(partition, W_EXPECTED_CRC), model.value[a_window(
                          partition, W_EXPECTED_CRC)] ^ (32'h1 << $urandom_range(31, 0)), 4'hF,
                          "CRC");
        snapshot_checked(partition, "CRC fail", status);
        check(status == SNAP_CRC, "CRC fail status");

        // A single table bit flips the CRC
        apb_write_checked(a_window(partition, W_EXPECTED_CRC), model.table_crc(partition, crc),
                          4'hF, "CRC");
        apb_commit_entry(partition, intervals - 1,
                         model.shadow[partition*16+intervals-1] ^ (160'h1 << $urandom_range(159, 0
                         )), "CRC");
        snapshot_checked(partition, "CRC fail on table", status);
        check(status == SNAP_CRC, "CRC fail on table status");
      end
    endtask

    // Every scan-enable depth reads back and reaches the run registers
    task automatic test_se_depth();
      bit [31:0] timing;
      bit [31:0] data;
      bit error;
      bit [RUN_CFG_WORDS*32-1:0] flat;
      blh_run_cfg_t cfg;
      blh_snap_status_e status;
      int partition;
      $display("[access] TIMING.se_depth read back and snapshot");
      for (int depth = 0; depth <= 3; depth++) begin
        partition = (depth == 0) ? NUM_PARTITIONS - 1 : $urandom_range(NUM_PARTITIONS - 1, 0);
        program_partition(partition, $urandom_range(4, 1), "se_depth");
        timing = ($urandom & 32'hFFFF_FCFF) | (32'(depth) << 8);
        apb_write_checked(a_window(partition, W_TIMING), timing, 4'hF, "se_depth");
        apb.read(a_window(partition, W_TIMING), data, error, 0);
        check(!error && data == (timing & 32'h3FF), $sformatf(
              "se_depth: TIMING reads %h expected %h", data, timing & 32'h3FF));
        snapshot_checked(partition, "se_depth", status);
        check(status == SNAP_OK, $sformatf("se_depth: snapshot status %s", status.name()));
        flat = '0;
        foreach (seen_words[index]) begin
          if (index < RUN_CFG_WORDS) flat[32*index+:32] = seen_words[index].data;
        end
        cfg = blh_run_cfg_t'(flat[RUN_CFG_W-1:0]);
        check(
            cfg.se_depth == SE_DEPTH_W'(depth) && cfg.dead_pre == timing[3:0] &&
              cfg.dead_post == timing[7:4],
            $sformatf(
            "se_depth: run registers hold depth %0d dead %h/%h, expected %0d %h/%h",
            cfg.se_depth,
            cfg.dead_pre,
            cfg.dead_post,
            depth,
            timing[3:0],
            timing[7:4]
            ));
      end
    endtask

    // Each configuration error, and CONFIG ahead of CRC
    task automatic config_case(int partition, bit [31:0] run_ctrl, bit [31:0] ratio,
                               bit [31:0] capture, bit [31:0] ate, bit good_crc,
                               blh_snap_status_e expected, string label);
      blh_snap_status_e status;
      apb_write_checked(a_window(partition, W_RUN_CTRL), run_ctrl, 4'hF, label);
      apb_write_checked(a_window(partition, W_RATIO), ratio, 4'hF, label);
      apb_write_checked(a_window(partition, W_CAPTURE), capture, 4'hF, label);
      apb_write_checked(a_window(partition, W_ATE), ate, 4'hF, label);
      apb_write_checked(a_window(partition, W_EXPECTED_CRC), model.table_crc(partition, crc
                        ) ^ (good_crc ? 32'h0 : 32'h1), 4'hF, label);
      snapshot_checked(partition, label, status);
      check(status == expected, $sformatf("%s: status %s", label, status.name()));
    endtask

    task automatic test_config_errors();
      int partition;
      bit [31:0] ones;
      bit [31:0] ate_mode;
      bit [31:0] ratio_all_two;
      $display("[access] snapshot configuration errors");
      partition = NUM_PARTITIONS - 1;
      program_partition(partition, 2, "config");
      ones = 0;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) ones |= 32'(1) << (3 * domain);
      ate_mode = 32'h1 | (32'h1 << 4);

      // Ratio and divider
      config_case(partition, 32'h10, 32'h3, ones, 0, 1, SNAP_CONFIG, "ratio code 3");
      config_case(partition, 32'h10 | (32'd2 << 8), 32'h1, ones, 0, 1, SNAP_CONFIG,
                  "divider 3 with 1:2");
      config_case(partition, 32'h10 | (32'd1 << 8), 32'h1 << (2 * (NUM_DOMAINS - 1)), ones, 0, 1,
                  SNAP_OK, "divider 2 with 1:2");
      config_case(partition, 32'h10 | (32'd1 << 8), 32'h2, ones, 0, 1, SNAP_CONFIG,
                  "divider 2 with 1:4");
      config_case(partition, 32'h10 | (32'd5 << 8), 32'h2, ones, 0, 1, SNAP_CONFIG,
                  "divider 6 with 1:4");
      config_case(partition, 32'h10 | (32'd7 << 8), 32'h2, ones, 0, 1, SNAP_OK,
                  "divider 8 with 1:4");
      ratio_all_two = 0;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) ratio_all_two |= 32'h1 << (2 * domain);
      config_case(partition, 32'h10 | (32'd4 << 8), ratio_all_two, ones, 0, 1, SNAP_CONFIG,
                  "divider 5 with every domain 1:2");

      // Pulse count
      config_case(partition, 32'h10, 0, ones | (32'd5 << (3 * (NUM_DOMAINS - 1))), 0, 1,
                  SNAP_CONFIG, "five pulses");
      config_case(partition, 32'h10, 0, 32'd4, 0, 1, SNAP_OK, "four pulses");

      // ATE groups and owners
      for (int group = 0; group < GROUPS; group++) begin
        apb_write_checked(a_ate_owner(group), 32'h100 | 32'(partition), 4'hF, "config owners");
      end
      config_case(partition, 32'h11, 0, ones, 0, 1, SNAP_OK, "ATE one group");
      config_case(partition, 32'h11, 0, ones, 32'h30, 1, SNAP_CONFIG, "ATE count code 3");
      if (GROUPS == 1) begin
        config_case(partition, 32'h11, 0, ones, 32'h10, 1, SNAP_CONFIG, "ATE two groups");
        config_case(partition, 32'h11, 0, ones, 32'h20, 1, SNAP_CONFIG, "ATE four groups");
        config_case(partition, 32'h11, 0, ones, 32'h01, 1, SNAP_CONFIG, "ATE base 1");
      end else begin
        config_case(partition, 32'h11, 0, ones, 32'h20, 1, SNAP_OK, "ATE four groups");
        config_case(partition, 32'h11, 0, ones, 32'h11, 1, SNAP_CONFIG, "ATE unaligned base");
        config_case(partition, 32'h11, 0, ones, 32'h12, 1, SNAP_OK, "ATE two groups at 2");
        config_case(partition, 32'h11, 0, ones, 32'h03, 1, SNAP_OK, "ATE one group at 3");
      end
      apb_write_checked(a_ate_owner(GROUPS - 1), 32'(partition), 4'hF, "owner disabled");
      config_case(partition, 32'h11, 0, ones, 32'(GROUPS - 1), 1, SNAP_CONFIG,
                  "ATE owner disabled");
      apb_write_checked(a_ate_owner(GROUPS - 1), 32'h100 | 32'((partition + 1) % NUM_PARTITIONS),
                        4'hF, "owner other");
      config_case(partition, 32'h11, 0, ones, 32'(GROUPS - 1), 1, SNAP_CONFIG,
                  "ATE owner names another partition");
      config_case(partition, 32'h10, 0, ones, 32'(GROUPS - 1), 1, SNAP_OK,
                  "BIST ignores the owners");

      // Configuration error ahead of CRC
      config_case(partition, 32'h10, 32'h3, ones, 0, 0, SNAP_CONFIG, "CONFIG before CRC");
      config_case(partition, 32'h10, 0, ones, 0, 0, SNAP_CRC, "CRC alone");

      // Owner writes refused while a named partition runs
      vif.sched_access_status.running = '0;
      vif.sched_access_status.running[partition] = 1'b1;
      apb_write_checked(a_ate_owner(0), 32'h100, 4'hF, "owner replaces a running partition");
      apb_write_checked(a_ate_owner(GROUPS - 1), 32'h100 | 32'(partition), 4'hF,
                        "owner names a running partition");
      tap_write_checked(a_ate_owner(0), 32'h100 | 32'(partition), "TAP owner names running");
      clear_running();
      apb_write_checked(a_ate_owner(0), 32'h100, 4'hF, "owner after the run");
      check_outputs("config");
    endtask

    // Writes to the partition under snapshot wait, and the snapshot keeps the old values
    task automatic test_snapshot_atomic();
      bit [31:0] words[$];
      blh_snap_status_e expected;
      longint accept_cycle;
      longint write_done_cycle;
      bit [31:0] table_data;
      bit error;
      int partition;
      $display("[access] snapshot atomicity against APB writes");
      for (int round = 0; round < 6; round++) begin
        partition = $urandom_range(NUM_PARTITIONS - 1, 0);
        program_partition(partition, $urandom_range(16, 1), "atomic");
        seen_words.delete();
        seen_word_cycle.delete();
        seen_rsp.delete();
        seen_rsp_cycle.delete();
        model.snapshot(partition, crc, words, expected);
        snapshot_request(partition, accept_cycle);
        repeat (round % 3) @(negedge vif.clk);
        case (round % 3)
          0: begin
            apb.write(a_window(partition, W_CHAIN_MASK), ~model.value[a_window(
                      partition, W_CHAIN_MASK)], 4'hF, error, 1);
            void'(model.write(
                MASTER_APB,
                a_window(
                    partition, W_CHAIN_MASK
                ),
                ~model.value[a_window(
                    partition, W_CHAIN_MASK
                )],
                4'hF
            ));
          end
          1: begin
            apb.write(a_window(partition, W_RUN_CTRL), model.value[a_window(partition, W_RUN_CTRL
                      )] ^ 32'h100, 4'hF, error, 1);
            void'(model.write(
                MASTER_APB,
                a_window(
                    partition, W_RUN_CTRL
                ),
                model.value[a_window(
                    partition, W_RUN_CTRL
                )] ^ 32'h100,
                4'hF
            ));
          end
          default: begin
            table_data = $urandom;
            apb.write(a_table(partition, 0, 0), table_data, 4'hF, error, 1);
            void'(model.write(MASTER_APB, a_table(partition, 0, 0), table_data, 4'hF));
          end
        endcase
        write_done_cycle = cycle;
        snapshot_wait(1);
        check(seen_rsp.size() == 1 && seen_rsp[0].status == expected, $sformatf(
              "atomic %0d: status", round));
        check(seen_words.size() == RUN_CFG_WORDS, "atomic: word count");
        check_snapshot_kept("atomic", round, words, write_done_cycle, "write");
        apb_read_checked(a_window(partition, W_CHAIN_MASK), "atomic read back");
        apb_read_checked(a_window(partition, W_RUN_CTRL), "atomic read back");
      end

      // Other partitions and the global registers go on
      partition = 0;
      program_partition(partition, 16, "atomic others");
      seen_rsp.delete();
      seen_rsp_cycle.delete();
      model.snapshot(partition, crc, words, expected);
      snapshot_request(partition, accept_cycle);
      apb_write_checked(A_BUDGET, $urandom, 4'hF, "atomic others", 1);
      check(apb.last_waits == 1, "global write during snapshot keeps its wait");
      if (NUM_PARTITIONS > 1) begin
        apb_read_checked(a_window(1, W_RUN_CTRL), "atomic others");
        check(apb.last_waits > 2 && apb.last_waits < HELD_READ_CYCLES, $sformatf(
              "other window read during snapshot waits %0d cycles", apb.last_waits));
      end
      snapshot_wait(1);
      check(seen_rsp.size() == 1 && seen_rsp[0].status == expected, "atomic others: status");
    endtask

    // Window accesses against snapshots, and window reset values after both resets
    task automatic test_window_port();
      bit [15:0] list[$];
      bit [15:0] window_words[$];
      bit [31:0] words[$];
      bit [31:0] data;
      bit [31:0] expected_data;
      bit [3:0] strb;
      blh_snap_status_e expected;
      blh_snap_status_e status;
      longint accept_cycle;
      bit error;
      bit known;
      int partition;
      int longest_read;
      int longest_write;
      bit tdo;
      $display("[access] window accesses held by a snapshot");
      longest_read = 0;
      longest_write = 0;
      for (int offset = 0; offset < 12; offset++) begin
        partition = offset % NUM_PARTITIONS;
        data = $urandom;
        program_partition(partition, 16, "held access");
        seen_rsp.delete();
        seen_rsp_cycle.delete();
        seen_words.delete();
        seen_word_cycle.delete();
        model.snapshot(partition, crc, words, expected);
        fork
          snapshot_request(partition, accept_cycle);
          begin
            repeat (offset % 6) @(negedge vif.clk);
            if (offset < 6) begin
              apb.read(a_window((partition + offset) % NUM_PARTITIONS, W_TIMING), data, error, 1);
              void'(model.read(a_window((partition + offset) % NUM_PARTITIONS, W_TIMING),
                               expected_data, known));
              check(data == expected_data && !error, $sformatf(
                    "held read %0d: %h expected %h", offset, data, expected_data));
              if (apb.last_waits + 1 > longest_read) longest_read = apb.last_waits + 1;
            end else begin
              apb.write(a_window(partition, W_CHAIN_MASK + 4), ~data, 4'b1100, error, 1);
              check(!error, "held write accepted");
              if (apb.last_waits + 1 > longest_write) longest_write = apb.last_waits + 1;
            end
          end
        join

        // A write taken before the snapshot started is in its copy
        if (offset >= 6 && last_apb_grant_cycle < accept_cycle) begin
          void'(model.write(MASTER_APB, a_window(partition, W_CHAIN_MASK + 4), ~data, 4'b1100));
          model.snapshot(partition, crc, words, expected);
        end
        snapshot_wait(1);
        check(seen_rsp.size() == 1 && seen_rsp[0].status == expected, $sformatf(
              "held access %0d: snapshot status", offset));
        foreach (seen_words[index]) begin
          if (index < words.size()) begin
            check(seen_words[index].data == words[index], $sformatf(
                  "held access %0d: run word %0d", offset, index));
          end
        end
        if (offset >= 6) begin
          if (last_apb_grant_cycle > accept_cycle) begin
            void'(model.write(MASTER_APB, a_window(partition, W_CHAIN_MASK + 4), ~data, 4'b1100));
          end
          apb_read_checked(a_window(partition, W_CHAIN_MASK + 4), "held write read back");
        end
      end
      $display("[access] longest held read has PREADY in access cycle %0d, write %0d",
               longest_read, longest_write);
      check(longest_read > 3 && longest_read <= HELD_READ_CYCLES, $sformatf(
            "held read: PREADY in access cycle %0d, at most %0d", longest_read,
            HELD_READ_CYCLES));
      check(longest_write > 2 && longest_write <= HELD_READ_CYCLES - 1, $sformatf(
            "held write: PREADY in access cycle %0d, at most %0d", longest_write,
            HELD_READ_CYCLES - 1));

      // Every stored window word, written with random strobes, then each reset
      address_list(list, 0);
      foreach (list[index]) begin
        if (list[index] >= 16'h1000 && list[index] < 16'h2000 && model.kind.exists(list[index]) &&
            (list[index] & 16'h00FF) != 16'h20 && (list[index] & 16'h00FF) != 16'h24) begin
          window_words.push_back(list[index]);
        end
      end
      for (int step = 0; step < 2; step++) begin
        $display("[access] window words after %s", step == 0 ? "rst_n" : "por_n");
        foreach (window_words[index]) begin
          data = $urandom;
          strb = ($urandom_range(1, 0) == 1) ? 4'hF : 4'($urandom);
          apb.write(window_words[index], data, strb, error);
          void'(model.write(MASTER_APB, window_words[index], data, strb));
        end
        foreach (window_words[index]) begin
          apb_read_checked(window_words[index], "window word before the reset");
        end
        if (step == 0) begin
          warm_reset(3);
        end else begin
          vif.guard_freeze = 1;
          vif.por_n = 0;
          vif.rst_n = 0;
          model.warm_reset();
          repeat (5) @(negedge vif.clk);
          vif.por_n = 1;
          vif.rst_n = 1;
          repeat (RESET_TO_THAW) @(negedge vif.clk);
          vif.guard_freeze = 0;

          // Leave Test-Logic-Reset for the TAP tests that follow
          tap.clock(0, 0, tdo);
        end
        foreach (window_words[index]) begin
          apb_read_checked(window_words[index], "window word after the reset", index == 0);
          check(index > 0 || apb.last_waits == 2, "first read after the reset keeps its waits");
        end
        partition = $urandom_range(NUM_PARTITIONS - 1, 0);
        snapshot_checked(partition, "snapshot of reset values", status);
      end
    endtask

    // Prefetch reads interleaved with snapshots
    task automatic test_prefetch_interleave();
      longint request_cycle;
      longint accept_cycle;
      int waits;
      int max_waits;
      int responses_before;
      bit [31:0] words[$];
      blh_snap_status_e expected;
      int partition;
      int other;
      $display("[access] prefetch reads interleaved with snapshots");
      partition = 0;
      other = NUM_PARTITIONS - 1;
      program_partition(partition, 16, "prefetch");
      program_partition(other, 16, "prefetch");
      model.snapshot(other, crc, words, expected);
      seen_rsp.delete();
      snapshot_request(other, accept_cycle);
      snapshot_wait(1);
      max_waits = 0;

      // Back-to-back snapshots against a stream of prefetches
      seen_rsp.delete();
      seen_rsp_cycle.delete();
      fork
        begin
          for (int round = 0; round < 6; round++) begin
            model.snapshot(partition, crc, words, expected);
            snapshot_request(partition, accept_cycle);
          end
        end
        begin
          for (int index = 0; index < 60; index++) begin
            seen_table_rsp.delete();
            seen_table_rsp_cycle.delete();
            vif.fabric_access_table_req.valid = 1;
            vif.fabric_access_table_req.partition = PART_W'(other);
            vif.fabric_access_table_req.entry = 4'(index % 16);
            request_cycle = cycle;
            responses_before = seen_rsp.size();
            @(negedge vif.clk);
            vif.fabric_access_table_req = '0;
            while (!vif.access_fabric_table_credit) @(negedge vif.clk);
            accept_cycle = cycle;
            waits = int'(accept_cycle - request_cycle);
            if (waits > max_waits) max_waits = waits;
            check(seen_rsp.size() - responses_before <= 1, $sformatf(
                  "prefetch %0d waited across %0d snapshots",
                  index,
                  seen_rsp.size() - responses_before
                  ));
            check(waits <= MAX_INTERVALS + 8 + UNIT_ROUND_TRIP, $sformatf(
                  "prefetch %0d waited %0d cycles", index, waits));
            repeat (2) @(negedge vif.clk);
            check(
                seen_table_rsp.size() == 1 &&
                      seen_table_rsp[0].data == model.active[other*16+index%16],
                $sformatf("prefetch %0d data", index));
            repeat ($urandom_range(3, 0)) @(negedge vif.clk);
          end
        end
      join
      snapshot_wait(6);
      check(seen_rsp.size() == 6, $sformatf("prefetch: %0d snapshot responses", seen_rsp.size()));
      check(max_waits > 0, "prefetch: some prefetch waited on a snapshot");
      $display("[access] longest prefetch wait %0d cycles", max_waits);
    endtask

    // Lock refuses configuration writes and every TAP write
    task automatic test_lock();
      bit apb_error;
      bit tap_error;
      bit expected;
      bit [15:0] list[$];
      $display("[access] lock");
      apb_write_checked(A_LOCK, 32'h1234_5678, 4'hF, "lock wrong key");
      apb_read_checked(A_LOCK, "lock wrong key");
      apb_write_checked(A_LOCK, KEY, 4'b0111, "lock partial key");
      apb_read_checked(A_LOCK, "lock partial key");

      // Lock set by APB in the cycle of a TAP write
      same_cycle_write(A_LOCK, KEY, 4'hF, A_UPDATE_MASK, 32'h3, apb_error, tap_error);
      expected = model.write(MASTER_APB, A_LOCK, KEY, 4'hF);
      check(apb_error == expected, "lock: APB sets lock");
      expected = model.write(MASTER_TAP, A_UPDATE_MASK, 32'h3, 4'hF);
      check(tap_error && expected, "lock: TAP write in the locking cycle refused");
      apb_read_checked(A_LOCK, "locked");
      apb_read_checked(A_UPDATE_MASK, "locked");

      // Configuration refused, the rest writable from APB
      address_list(list, 0);
      clear_seen();
      foreach (list[index]) begin
        if (list[index] != A_LOCK) begin
          apb_write_checked(list[index], $urandom, 4'hF, "locked");
        end
      end
      repeat (4) @(negedge vif.clk);
      check_pulses("locked");
      foreach (list[index]) apb_read_checked(list[index], "locked read back");
      apb_commit_entry(1 % NUM_PARTITIONS, 4, random_entry(), "locked table");
      for (int part = 0; part < 5; part++) begin
        apb_read_checked(a_table(1 % NUM_PARTITIONS, 4, part), "locked table read back");
      end
      tap_write_checked(A_UPDATE_MASK, 32'h1, "locked TAP");
      tap_write_checked(a_window(0, W_EXPECTED_CRC), 32'h1, "locked TAP");
      tap_write_checked(a_table(0, 0, 0), 32'h1, "locked TAP table");
      tap_write_checked(A_LOCK, KEY, "locked TAP lock");
      tap_read_checked(A_LOCK, "locked TAP read");
      tap_read_checked(a_window(0, W_RUN_CTRL), "locked TAP read");
      check_outputs("locked");

      // Only a reset clears it
      warm_reset(3);
      apb_read_checked(A_LOCK, "lock after reset");
      apb_write_checked(A_BUDGET, 32'h55, 4'hF, "unlocked after reset");
      check_outputs("lock reset");
    endtask

    // Warm reset alone, mid-traffic, and an access in the first cycle after it
    task automatic test_warm_reset();
      bit [63:0] shifted;
      bit [31:0] data;
      bit error;
      bit [49:0] status;
      $display("[access] warm reset alone");
      tap.ir_scan(4'b1000, status[3:0]);

      // Reset in the middle of APB traffic
      fork
        begin
          for (int index = 0; index < 20; index++) begin
            apb.write(A_UPDATE_MASK, $urandom, 4'hF, error);
          end
        end
        begin
          repeat (25) @(negedge vif.clk);
          warm_reset(5);
        end
      join
      model.warm_reset();
      warm_reset(2);
      apb_read_checked(A_UPDATE_MASK, "after reset");
      check_outputs("after warm reset");

      // First cycle after the internal reset, freeze still high
      vif.guard_freeze = 1;
      repeat (FREEZE_TO_RESET) @(negedge vif.clk);
      vif.rst_n = 0;
      model.warm_reset();
      repeat (3) @(negedge vif.clk);
      fork
        begin
          vif.rst_n = 1;
          repeat (RESET_TO_THAW) @(negedge vif.clk);
          vif.guard_freeze = 0;
        end
        apb_write_checked(A_TIMER_PERIOD, 32'hCAFE, 4'hF, "first cycle after rst_n", 1);
      join
      apb_read_checked(A_TIMER_PERIOD, "first cycle after rst_n");

      // First cycle after the freeze lifts
      vif.guard_freeze = 1;
      repeat (FREEZE_TO_RESET) @(negedge vif.clk);
      vif.rst_n = 0;
      model.warm_reset();
      repeat (3) @(negedge vif.clk);
      vif.rst_n = 1;
      repeat (RESET_TO_THAW) @(negedge vif.clk);
      vif.guard_freeze = 0;
      apb_read_checked(A_QUIESCE_TIMEOUT, "first cycle after freeze", 1);
      check(apb.last_waits == 2, "first access after freeze keeps its waits");

      // Reset ends while an APB write is already in its access phase
      vif.guard_freeze = 1;
      repeat (FREEZE_TO_RESET) @(negedge vif.clk);
      vif.rst_n = 0;
      model.warm_reset();
      repeat (2) @(negedge vif.clk);
      fork
        apb_write_checked(A_TIMER_PERIOD, 32'h0BAD_F00D, 4'hF, "rst_n ends in access phase", 1);
        begin
          repeat (3) @(negedge vif.clk);
          vif.rst_n = 1;
          repeat (RESET_TO_THAW) @(negedge vif.clk);
          vif.guard_freeze = 0;
        end
      join
      apb_read_checked(A_TIMER_PERIOD, "rst_n ends in access phase");

      // TAP during reset reports core in reset and has no effect
      vif.guard_freeze = 1;
      repeat (FREEZE_TO_RESET) @(negedge vif.clk);
      vif.rst_n = 0;
      model.warm_reset();
      tap.idle(4);
      tap.regacc_update(2'd2, A_UPDATE_MASK, 32'h1, status);
      tap.idle(2);
      tap.dr_scan(64'h0, 50, shifted);
      check(shifted[0] && shifted[1] && shifted[2] && !shifted[3], $sformatf(
            "TAP update in reset completes with error, status %b", shifted[3:0]));
      vif.rst_n = 1;
      repeat (RESET_TO_THAW) @(negedge vif.clk);
      vif.guard_freeze = 0;
      tap.idle(4);
      tap_read_checked(A_UPDATE_MASK, "TAP after rst_n");
      tap_write_checked(A_UPDATE_MASK, 32'h2, "TAP after rst_n");
      apb_read_checked(A_UPDATE_MASK, "TAP after rst_n");

      // TAP access in flight across a warm reset completes after it
      tap.regacc_update(2'd2, A_PERIODIC_MASK, 32'h1, status);
      warm_reset(4);
      tap.regacc_wait(status);
      check(status[0] && !status[3], "TAP access across warm reset ends");
      apb.read(A_PERIODIC_MASK, data, error);
      check(!error && (data == 0 || data == 1), $sformatf(
            "TAP write across warm reset lands whole or not at all, %h", data));
      model.value[A_PERIODIC_MASK] = data;
    endtask

    // TAP reset alone, mid-access, and an access right after it
    task automatic test_tap_reset();
      bit [31:0] old_value;
      bit [31:0] new_value;
      realtime cut_delay;
      int cut_landed;
      bit [31:0] data;
      bit tdo;
      bit [3:0] captured;
      bit [63:0] shifted;
      bit [49:0] status;
      bit error;
      $display("[access] TAP reset alone");
      cut_landed = 0;
      for (int round = 0; round < 12; round++) begin
        tap.ir_scan(4'b1000, captured);
        old_value = model.value[A_UPDATE_MASK];
        new_value = ~old_value & 32'((64'd1 << NUM_PARTITIONS) - 1);
        cut_delay = 500ps + round * 700ps;
        fork
          begin
            tap.regacc_update_cut(2'd2, A_UPDATE_MASK, new_value, cut_delay);
          end
          begin
            for (int index = 0; index < 10; index++) begin
              apb_write_checked(A_KEYON_MASK, $urandom, 4'hF, "APB during trst_n");
            end
          end
        join

        // IDCODE and register access from the first TCK after the reset
        tap.clock(0, 0, tdo);
        tap.dr_scan(64'h0, 32, shifted);
        check(shifted[31:0] == IDCODE_VALUE, "IDCODE right after trst_n");
        tap.ir_scan(4'b1000, captured);
        tap.regacc_wait(status);
        check(!status[3], "handshake idle after trst_n");
        apb.read(A_UPDATE_MASK, data, error);
        check(data == new_value, $sformatf("write cut by trst_n still lands, %h", data));
        if (data == new_value) cut_landed++;
        model.value[A_UPDATE_MASK] = data;
        tap_write_checked(A_UPDATE_MASK, 32'h5, "TAP after trst_n");
        tap_read_checked(A_UPDATE_MASK, "TAP after trst_n");
      end
      $display("[access] %0d of 12 writes cut by trst_n landed", cut_landed);
    endtask

    // TAP update in the first tck cycle after the internal reset asserts
    task automatic test_tap_warm_reset_edge();
      bit [63:0] shifted;
      bit [3:0] captured;
      bit unused_tdo;
      $display("[access] TAP update at the start of a warm reset");
      tap.ir_scan(4'b1000, captured);
      tap_write_checked(A_HOLD_LIMIT, 32'hFFFF_FFFF, "before the warm reset");
      tap.regacc_hold_update(2'd2, A_HOLD_LIMIT, 32'h1234_5678);

      // Assert the reset with tck low in Update-DR, then send the update
      vif.guard_freeze = 1;
      repeat (FREEZE_TO_RESET) @(negedge vif.clk);
      vif.rst_n = 0;
      model.warm_reset();
      tap.clock(0, 0, unused_tdo);
      tap.dr_scan(64'h0, 50, shifted);
      $display("[access] status of the first capture after the update: %b", shifted[3:0]);
      check(shifted[3:0] == 4'b0111, $sformatf(
            "TAP update in warm reset: status %b, expected done, error and core in reset",
            shifted[3:0]
            ));

      // Release the reset; the refused write must not land afterwards
      repeat (20) @(negedge vif.clk);
      vif.rst_n = 1;
      repeat (RESET_TO_THAW) @(negedge vif.clk);
      vif.guard_freeze = 0;
      tap.idle(4);
      tap.dr_scan(64'h0, 50, shifted);
      check(shifted[3:0] == 4'b0011, $sformatf(
            "TAP update refused in warm reset: status %b after the reset, expected done and error",
            shifted[3:0]));
      apb_read_checked(A_HOLD_LIMIT, "TAP write refused in warm reset");
      tap_write_checked(A_HOLD_LIMIT, 32'h0BAD_F00D, "first TAP write after the warm reset");
      apb_read_checked(A_HOLD_LIMIT, "first TAP write after the warm reset");
    endtask

    // A commit right after a warm reset finds nothing staged, whichever entry it names
    task automatic test_commit_after_reset();
      bit [3:0] captured;
      $display("[access] table commits with nothing staged after a warm reset");
      warm_reset(8);
      apb_write_checked(a_table(0, 0, 4), 32'h0000_0001, 4'hF, "APB commit of entry 0.0 after reset");
      apb_write_checked(a_table(NUM_PARTITIONS - 1, MAX_INTERVALS - 1, 4), 32'h0000_0001, 4'hF,
                        "APB commit of the last entry after reset");
      tap.ir_scan(4'b1000, captured);
      tap_write_checked(a_table(0, 0, 4), 32'h0000_0001, "TAP commit of entry 0.0 after reset");
      apb_read_checked(a_table(0, 0, 4), "entry 0.0 after refused commits");
    endtask

    // An update on the second tck edge after the unfreeze still sees the core in reset
    task automatic test_tap_unfreeze_edges();
      bit [49:0] shift_value;
      bit [63:0] shifted;
      bit [3:0] captured;
      bit unused_tdo;
      $display("[access] TAP update on the second tck edge after the guard unfreezes");
      tap.ir_scan(4'b1000, captured);

      // Freeze and reset the core, then shift a write and park in Exit1-DR
      vif.guard_freeze = 1;
      repeat (FREEZE_TO_RESET) @(negedge vif.clk);
      vif.rst_n = 0;
      model.warm_reset();
      shift_value = {32'h1357_9BDF, A_HOLD_LIMIT, 2'd2};
      tap.clock(1, 0, unused_tdo);
      tap.clock(0, 0, unused_tdo);
      tap.clock(0, 0, unused_tdo);
      for (int index = 0; index < 50; index++) begin
        tap.clock(index == 49, shift_value[index], unused_tdo);
      end

      // Release and unfreeze with tck stopped
      repeat (20) @(negedge vif.clk);
      vif.rst_n = 1;
      repeat (RESET_TO_THAW) @(negedge vif.clk);
      vif.guard_freeze = 0;
      repeat (4) @(negedge vif.clk);

      // Edge 1 enters Update-DR, edge 2 sends the write
      tap.clock(1, 0, unused_tdo);
      tap.clock(0, 0, unused_tdo);
      tap.idle(4);
      tap.dr_scan(64'h0, 50, shifted);
      $display("[access] status of the write sent on the second edge: %b", shifted[3:0]);
      check(shifted[3:0] == 4'b0011, $sformatf(
            "TAP write on the second tck edge after the unfreeze: status %b, expected refused with core in reset clear",
            shifted[3:0]));
      apb_read_checked(A_HOLD_LIMIT, "TAP write on the second tck edge after the unfreeze");
      tap_write_checked(A_HOLD_LIMIT, 32'h2468_ACE0, "next TAP write after the unfreeze");
      apb_read_checked(A_HOLD_LIMIT, "next TAP write after the unfreeze");
    endtask

    // por_n alone puts the TAP in Test-Logic-Reset, tck stopped
    task automatic test_tap_por();
      bit [63:0] shifted;
      bit [3:0] captured;
      bit tdo;
      int tdo_en_high;
      $display("[access] por_n with the TAP parked in Shift-DR");
      tap.ir_scan(4'b1111, captured);
      tap.clock(1, 0, tdo);
      tap.clock(0, 0, tdo);
      tap.clock(0, 0, tdo);
      repeat (4) @(negedge vif.clk);
      check(vif.tdo_en, "tdo_en high in Shift-DR of BYPASS before por_n");

      // Hold por_n low with trst_n high and tck stopped, frozen as the reset
      // controller keeps Access under a power-on reset
      vif.guard_freeze = 1;
      vif.por_n = 0;
      vif.rst_n = 0;
      model.warm_reset();
      tdo_en_high = 0;
      @(negedge vif.clk);
      for (int cycle = 1; cycle < 40; cycle++) begin
        @(negedge vif.clk);
        if (vif.tdo_en) tdo_en_high++;
      end
      check(tdo_en_high == 0, $sformatf("tdo_en high in %0d cycles of por_n", tdo_en_high));

      // Leave Test-Logic-Reset on the first tck edge and read IDCODE
      vif.por_n = 1;
      vif.rst_n = 1;
      repeat (4) @(negedge vif.clk);
      tap.clock(0, 0, tdo);
      tap.dr_scan(64'h0, 32, shifted);
      $display("[access] first DR scan after por_n: %h", shifted[31:0]);
      check(shifted[31:0] == IDCODE_VALUE, $sformatf(
            "first DR scan after por_n %h, expected IDCODE %h", shifted[31:0], IDCODE_VALUE));
      vif.guard_freeze = 0;
      tap.ir_scan(4'b1000, captured);
      tap_read_checked(A_LOCK, "TAP read after por_n");
    endtask

    // Status after an update refused in a long warm reset. The capture falls on
    // tck edge 1 to 4 after the thaw, with tck stopped over the thaw.
    task automatic test_tap_refused_thaw();
      bit [63:0] shifted;
      bit [49:0] status;
      bit [3:0] captured;
      bit [3:0] expected;
      longint reset_cycle;
      longint thaw_cycle;
      time saved_half_period;
      bit unused_tdo;
      $display("[access] status of an update refused in a long warm reset, after the thaw");
      saved_half_period = tap.half_period;
      tap.half_period   = 12ns;
      tap.ir_scan(4'b1000, captured);
      tap_write_checked(A_HOLD_LIMIT, 32'h0000_00A5, "before the long warm reset");
      for (int capture_edge = 1; capture_edge <= 4; capture_edge++) begin

        // Hold the core in reset for 2,000 cycles and send a write in it
        vif.guard_freeze = 1;
        repeat (FREEZE_TO_RESET) @(negedge vif.clk);
        vif.rst_n   = 0;
        reset_cycle = cycle;
        model.warm_reset();
        tap.idle(2);
        tap.regacc_update(2'd2, A_HOLD_LIMIT, 32'h5A5A_0000 | capture_edge, status);
        tap.dr_scan(64'h0, 50, shifted);
        check(shifted[3:0] == 4'b0111, $sformatf(
              "update in a long warm reset: status %b, expected done, error and core in reset",
              shifted[3:0]
              ));

        // Park the TAP so that the capture falls on the chosen edge
        if (capture_edge <= 2) tap.clock(1, 0, unused_tdo);
        if (capture_edge == 1) tap.clock(0, 0, unused_tdo);
        while (cycle - reset_cycle < 2000) @(negedge vif.clk);
        vif.rst_n = 1;
        repeat (RESET_TO_THAW) @(negedge vif.clk);
        vif.guard_freeze = 0;
        thaw_cycle = cycle;
        repeat (4) @(negedge vif.clk);

        // Capture on the chosen edge, then shift with op 0
        if (capture_edge >= 3) begin
          tap.idle(capture_edge - 3);
          tap.clock(1, 0, unused_tdo);
        end
        if (capture_edge >= 2) tap.clock(0, 0, unused_tdo);
        tap.clock(0, 0, unused_tdo);
        tap.regacc_shift_status(status);
        expected = (capture_edge <= 2) ? 4'b0111 : 4'b0011;
        $display("[access] capture on tck edge %0d after the thaw: status %b", capture_edge,
                 status[3:0]);
        check(status[3:0] == expected, $sformatf(
              "capture on tck edge %0d after the thaw: status %b, expected %b",
              capture_edge,
              status[3:0],
              expected
              ));

        // Later scans still show the refused access, with the core out of reset
        for (int scan = 0; scan < 3; scan++) begin
          tap.idle(20 + 40 * scan);
          tap.dr_scan(64'h0, 50, shifted);
          check(shifted[3:0] == 4'b0011, $sformatf(
                "scan %0d cycles after the thaw: status %b, expected done and error",
                cycle - thaw_cycle,
                shifted[3:0]
                ));
        end
        apb_read_checked(A_HOLD_LIMIT, "write refused in a long warm reset");
      end

      // The next write lands with a clean status
      tap.regacc_update(2'd2, A_HOLD_LIMIT, 32'h0000_C3C3, status);
      tap.regacc_wait(status);
      check(status[3:0] == 4'b0001, $sformatf(
            "write after the refused one: status %b, expected done only", status[3:0]));
      void'(model.write(MASTER_TAP, A_HOLD_LIMIT, 32'h0000_C3C3, 4'hF));
      apb_read_checked(A_HOLD_LIMIT, "write after the refused one");
      tap.half_period = saved_half_period;
    endtask

    // Read ID and write from the first tck edges after a reset of the TAP
    task automatic tap_first_accesses(bit [31:0] data, string label);
      bit [31:0] read_data;
      bit [3:0] captured;
      bit error;
      bit done;
      tap.reset_logic();
      tap.ir_scan(4'b1000, captured);
      tap.read(A_ID, read_data, error, done);
      check(done && !error && read_data == ID_VALUE, $sformatf(
            "%s: TAP read of ID done %0d error %0d data %h, expected %h",
            label,
            done,
            error,
            read_data,
            ID_VALUE
            ));
      apb_read_checked(A_TIMER_PERIOD, label);
      tap_write_checked(A_TIMER_PERIOD, data, label);
      apb_read_checked(A_TIMER_PERIOD, label);
    endtask

    // por_n of 1 to 10 cycles while a TAP write waits for its acknowledge,
    // tck stopped. At the Access ports the core reset and the freeze come
    // with it, as the reset controller gives them.
    task automatic test_tap_por_in_flight();
      bit [49:0] status;
      bit [3:0] captured;
      string label;
      $display("[access] por_n of 1 to 10 cycles with a TAP write in flight and tck stopped");
      for (int por_cycles = 1; por_cycles <= 10; por_cycles++) begin
        label = $sformatf("por_n of %0d cycles", por_cycles);
        tap.ir_scan(4'b1000, captured);

        // Send a write and clock once more in Run-Test/Idle with the request up
        tap.regacc_update(2'd2, A_TIMER_PERIOD, 32'h0000_1000 + por_cycles, status);
        tap.idle(1);
        check(vif.probe_tap_req && !vif.probe_tap_ack, $sformatf(
              "%s: request not waiting at the last tck edge", label));

        // Pulse por_n with tck stopped
        repeat (3) @(negedge vif.clk);
        vif.guard_freeze = 1;
        vif.por_n = 0;
        vif.rst_n = 0;
        model.warm_reset();
        repeat (por_cycles) @(negedge vif.clk);
        vif.por_n = 1;
        @(negedge vif.clk);
        vif.rst_n = 1;

        // Restart tck while the freeze runs out
        fork
          begin
            repeat (RESET_TO_THAW) @(negedge vif.clk);
            vif.guard_freeze = 0;
          end
          tap_first_accesses(32'h0000_2000 + por_cycles, label);
        join
      end
    endtask

    // Power-up with tck stopped, then a read and a write from its first edges
    task automatic test_tap_power_up();
      $display("[access] TAP accesses from the first tck edges after power-up");
      tap_first_accesses(32'h0000_3000, "first tck edges after power-up");
    endtask

    // Send a TAP write and start a warm reset a set number of cycles after
    // the core sees its request
    task automatic tap_write_across_warm_reset(bit [15:0] addr, bit [31:0] data, int offset,
                                               output bit [49:0] status);
      fork
        begin
          tap.regacc_update(2'd2, addr, data, status);
          tap.regacc_wait(status);
        end
        begin
          wait_tap_request(0);
          repeat (offset) @(negedge vif.clk);
          warm_reset(6);
        end
      join
      repeat (8) @(negedge vif.clk);
    endtask

    // Stage a TAP table word and reset the core across its commit. A commit
    // that lands must report no error, and one that reports an error must
    // leave the old word, since the warm reset drops the staged parts.
    task automatic sweep_table_commit(int offset, inout int carried, inout int refused);
      bit [ENTRY_BITS-1:0] old_entry;
      bit [ENTRY_BITS-1:0] new_entry;
      bit [ENTRY_BITS-1:0] expected_entry;
      bit [49:0] status;
      bit [31:0] data;
      bit error;
      int partition;
      int entry;
      partition = NUM_PARTITIONS - 1;
      entry = offset % 16;
      old_entry = random_entry();
      new_entry = ~old_entry;
      apb_commit_entry(partition, entry, old_entry, "sweep commit setup");
      for (int part = 0; part < 4; part++) begin
        tap_write_checked(a_table(partition, entry, part), new_entry[32*part+:32],
                          "sweep commit staging");
      end

      // Freeze the guard a set number of cycles after the core sees the commit
      tap_write_across_warm_reset(a_table(partition, entry, 4), new_entry[128+:32], offset, status);

      // Compare the whole word with the outcome that the status reports
      check(status[0] && !status[3], $sformatf(
            "commit sweep offset %0d: access not finished, status %b", offset, status[3:0]));
      expected_entry = status[1] ? old_entry : new_entry;
      if (status[1]) refused++;
      else carried++;
      model.shadow[partition*16+entry] = expected_entry;
      for (int part = 0; part < 5; part++) begin
        apb.read(a_table(partition, entry, part), data, error);
        check(!error && data == expected_entry[32*part+:32], $sformatf(
              "commit sweep offset %0d: part %0d reads %h, expected %h for status %b",
              offset,
              part,
              data,
              expected_entry[32*part+:32],
              status[3:0]
              ));
      end
    endtask

    // Run one APB write or read and start a warm reset a set number of cycles
    // after its setup phase. Sample the port just after each falling edge, so
    // a reset driven on that edge is already seen.
    task automatic apb_across_warm_reset(bit write, bit [15:0] addr, bit [31:0] data, int offset,
                                         output int phase, output bit frozen,
                                         output bit [31:0] rdata, output bit error,
                                         input bit [3:0] strb = 4'hF);
      bit setup_driven;
      int reset_phase;
      setup_driven = 0;
      reset_phase = 0;
      fork
        begin
          apb.idle_then_setup(write, addr, data, strb, 1);
          setup_driven = 1;
          @(negedge vif.clk);
          #(100ps);
          vif.PENABLE = 1;
          while (!vif.PREADY) begin
            @(negedge vif.clk);
            #(100ps);
          end
          phase = reset_phase;
          frozen = vif.guard_freeze;
          rdata = vif.PRDATA;
          error = vif.PSLVERR;
          @(negedge vif.clk);
          vif.PSEL = 0;
          vif.PENABLE = 0;
        end
        begin
          wait (setup_driven);
          repeat (offset) @(negedge vif.clk);
          vif.guard_freeze = 1;
          repeat (FREEZE_TO_RESET) @(negedge vif.clk);
          vif.rst_n = 0;
          reset_phase = 1;
          repeat (4) @(negedge vif.clk);
          vif.rst_n = 1;
          reset_phase = 2;
          repeat (RESET_TO_THAW) @(negedge vif.clk);
          vif.guard_freeze = 0;
        end
      join
      repeat (4) @(negedge vif.clk);
    endtask

    // Warm reset swept across an APB table commit, a command and a read.
    // Each transfer completes before the reset with its effect kept, or after
    // it against the reset state, never both.
    task automatic test_apb_warm_reset_sweep(int offsets);
      bit [ENTRY_BITS-1:0] old_entry;
      bit [ENTRY_BITS-1:0] new_entry;
      bit [31:0] command;
      bit [31:0] rdata;
      bit [31:0] expected_data;
      bit error;
      bit expected_error;
      bit frozen;
      bit known;
      int phase;
      int partition;
      int entry;
      int done_early;
      int done_late;
      int in_freeze;
      $display("[access] warm reset swept across APB transfers");
      done_early = 0;
      done_late = 0;
      in_freeze = 0;
      partition = 0;
      for (int offset = 0; offset < offsets; offset++) begin
        for (int kind = 0; kind < 4; kind++) begin
          clear_seen();

          // Stage the entry, or give the read a value the reset changes
          entry = offset % 16;
          old_entry = random_entry();
          new_entry = ~old_entry;
          command = 32'(1) << (offset % NUM_PARTITIONS);
          case (kind)
            0: begin
              apb_commit_entry(partition, entry, old_entry, "APB sweep setup");
              for (int part = 0; part < 4; part++) begin
                apb_write_checked(a_table(partition, entry, part), new_entry[32*part+:32], 4'hF,
                                  "APB sweep staging");
              end
            end
            2: apb_write_checked(A_BUDGET, 32'h0000_1357, 4'hF, "APB sweep setup");
            3: apb_write_checked(a_window(partition, W_CHAIN_MASK), old_entry[31:0], 4'hF,
                                 "APB sweep setup");
            default: ;
          endcase

          // Send the transfer across the reset
          case (kind)
            0: apb_across_warm_reset(1, a_table(partition, entry, 4), new_entry[128+:32], offset,
                                     phase, frozen, rdata, error);
            1: apb_across_warm_reset(1, A_CMD_START, command, offset, phase, frozen, rdata, error);
            3:
            apb_across_warm_reset(1, a_window(partition, W_CHAIN_MASK), new_entry[31:0], offset,
                                  phase, frozen, rdata, error, 4'b0101);
            default: apb_across_warm_reset(0, A_BUDGET, 0, offset, phase, frozen, rdata, error);
          endcase
          check(phase != 1, $sformatf("APB sweep offset %0d kind %0d: PREADY in the core reset",
                                      offset, kind));
          if (phase == 0) begin
            done_early++;
            if (frozen) in_freeze++;
          end else begin
            done_late++;
            model.warm_reset();
          end

          // Predict the transfer from the state it ran against
          case (kind)
            0: expected_error = model.write(MASTER_APB, a_table(partition, entry, 4),
                                            new_entry[128+:32], 4'hF);
            1: expected_error = model.write(MASTER_APB, A_CMD_START, command, 4'hF);
            3:
            expected_error = model.write(MASTER_APB, a_window(partition, W_CHAIN_MASK),
                                         new_entry[31:0], 4'b0101);
            default: begin
              expected_error = model.read(A_BUDGET, expected_data, known);
              check(rdata == expected_data, $sformatf(
                    "APB sweep offset %0d: BUDGET read %h in phase %0d, expected %h",
                    offset, rdata, phase, expected_data));
            end
          endcase
          if (phase == 0) model.warm_reset();
          check(error == expected_error, $sformatf(
                "APB sweep offset %0d kind %0d: PSLVERR %0d, expected %0d, phase %0d",
                offset, kind, error, expected_error, phase));

          // Check the effect landed exactly once
          check_pulses($sformatf("APB sweep offset %0d kind %0d", offset, kind));
          if (kind == 0) begin
            for (int part = 0; part < 5; part++) begin
              apb_read_checked(a_table(partition, entry, part), $sformatf(
                               "APB sweep offset %0d commit", offset));
            end
          end
          apb_read_checked(A_BUDGET, "APB sweep budget");
          apb_read_checked(a_window(partition, W_CHAIN_MASK), "APB sweep window word");
        end
      end
      $display("[access] %0d swept transfers done before the reset (%0d in the freeze), %0d after",
               done_early, in_freeze, done_late);
      check(in_freeze > 0 && done_late > 0, "APB sweep missed the last cycles before the freeze");
    endtask

    // Warm reset swept across a snapshot's window reads. A snapshot that the
    // freeze meets in its window reads sends no response, and the next one of
    // the partition copies the reset values.
    task automatic test_snapshot_warm_reset();
      int window_words[$];
      bit [31:0] words[$];
      blh_snap_status_e expected;
      blh_snap_status_e status;
      longint accept_cycle;
      longint freeze_cycle;
      string label;
      int word_offset;
      int word_index;
      int partition;
      int completed;
      int cut;
      $display("[access] warm reset swept across a snapshot's window reads");

      // Offsets of the stored window words
      foreach (model.kind[addr]) begin
        word_offset = int'(addr) - int'(a_window(0, 0));
        if (word_offset >= 0 && word_offset < 256 && word_offset != W_RESULT &&
            word_offset != W_STATUS) begin
          window_words.push_back(word_offset);
        end
      end

      completed = 0;
      cut = 0;
      for (int offset = 0; offset < window_words.size() + 8; offset++) begin
        label = $sformatf("snapshot sweep offset %0d", offset);
        partition = offset % NUM_PARTITIONS;
        program_partition(partition, 2, label);
        model.snapshot(partition, crc, words, expected);
        seen_words.delete();
        seen_word_cycle.delete();
        seen_rsp.delete();
        seen_rsp_cycle.delete();

        // Freeze a set number of cycles after the snapshot is taken
        snapshot_request(partition, accept_cycle);
        repeat (offset) @(negedge vif.clk);
        freeze_cycle = cycle;
        warm_reset(3);
        repeat (40) @(negedge vif.clk);

        // Complete before the internal reset, or no response at all
        if (seen_rsp.size() > 0) begin
          completed++;
          check(
              seen_rsp.size() == 1 && seen_rsp[0].status == expected &&
                    seen_rsp[0].partition == PART_W'(partition),
              $sformatf("%s: snapshot response", label));
          check(seen_rsp_cycle[0] <= freeze_cycle + longint'(FREEZE_TO_RESET), $sformatf(
                "%s: response in cycle %0d, after the internal reset",
                label,
                seen_rsp_cycle[0] - freeze_cycle
                ));
          check(seen_words.size() == RUN_CFG_WORDS, $sformatf(
                "%s: %0d snapshot words, expected %0d", label, seen_words.size(), RUN_CFG_WORDS));
        end else begin
          cut++;
          check(completed == 0, $sformatf(
                "%s: cut, though an earlier freeze let one complete", label));
        end
        foreach (seen_words[index]) begin
          word_index = int'(seen_words[index].index);
          check(
              seen_words[index].partition == PART_W'(partition) && word_index < words.size() &&
                    seen_words[index].data == words[word_index],
              $sformatf("%s: snapshot word %0d", label, word_index));
        end

        // Reset values at the port and in the next snapshot
        foreach (window_words[index]) begin
          apb_read_checked(a_window(partition, window_words[index]), $sformatf(
                           "%s: window word after the reset", label), index == 0);
        end
        snapshot_checked(partition, $sformatf("%s: snapshot of the reset values", label), status);

        // Copy both entries again, so the active table matches the model
        apb_write_checked(a_window(partition, W_RUN_CTRL), 32'h10, 4'hF, label);
        snapshot_checked(partition, $sformatf("%s: snapshot of both entries", label), status);
      end
      $display("[access] %0d snapshots completed before the reset, %0d cut by it", completed, cut);
      check(completed > 0 && cut > 0, "snapshot sweep did not straddle the last window read");
    endtask

    // Warm reset swept across one TAP command write, cycle by cycle
    task automatic test_tap_warm_reset_sweep(int offsets);
      bit [49:0] status;
      bit [3:0] captured;
      bit [31:0] command;
      int carried;
      int refused;
      $display("[access] warm reset swept across a TAP CMD_START write");
      tap.ir_scan(4'b1000, captured);
      carried = 0;
      refused = 0;
      for (int offset = 0; offset < offsets; offset++) begin
        clear_seen();
        command = 32'(1) << (offset % NUM_PARTITIONS);

        // Freeze the guard a set number of cycles after the core sees the request
        tap_write_across_warm_reset(A_CMD_START, command, offset, status);

        // Carried out once with a clean status, or refused with no effect
        check(status[0] && !status[3], $sformatf(
              "sweep offset %0d: access not finished, status %b", offset, status[3:0]));
        if (!status[1]) begin
          void'(model.write(MASTER_TAP, A_CMD_START, command, 4'hF));
          carried++;
        end else begin
          refused++;
        end
        check(seen_start == model.expected_start, $sformatf(
              "sweep offset %0d: %0d CMD_START pulses for status %b, expected %0d",
              offset,
              seen_start.size(),
              status[3:0],
              model.expected_start.size()
              ));
        clear_seen();
      end
      $display("[access] %0d swept writes carried out, %0d refused", carried, refused);

      // Sweep again across the committing part of a TAP table write
      $display("[access] warm reset swept across a TAP table commit");
      carried = 0;
      refused = 0;
      for (int offset = 0; offset < offsets / 2; offset++) begin
        sweep_table_commit(offset, carried, refused);
      end
      $display("[access] %0d swept commits carried out, %0d refused", carried, refused);
      tap_write_checked(A_HOLD_LIMIT, 32'h0000_1234, "TAP write after the sweep");
      apb_read_checked(A_HOLD_LIMIT, "TAP write after the sweep");
    endtask

    // A TAP write to the partition under snapshot waits as well
    task automatic test_snapshot_tap();
      bit [31:0] words[$];
      blh_snap_status_e expected;
      longint accept_cycle;
      bit [49:0] status;
      bit [3:0] captured;
      bit [31:0] new_value;
      bit [15:0] target;
      int partition;
      $display("[access] snapshot atomicity against a TAP write");
      tap.ir_scan(4'b1000, captured);
      for (int round = 0; round < 3; round++) begin
        partition = $urandom_range(NUM_PARTITIONS - 1, 0);
        program_partition(partition, 16, "TAP atomic");
        seen_words.delete();
        seen_word_cycle.delete();
        seen_rsp.delete();
        seen_rsp_cycle.delete();
        model.snapshot(partition, crc, words, expected);
        target = a_window(partition, W_CHAIN_MASK + 4 * (round % (NUM_CHAINS / 32)));
        new_value = ~model.value[target];
        fork
          begin
            tap.regacc_update(2'd2, target, new_value, status);
            tap.regacc_wait(status);
          end
          begin
            wait_tap_request(1);
            snapshot_request(partition, accept_cycle);
          end
        join
        check(status[0] && !status[1], "TAP atomic: write done without error");
        void'(model.write(MASTER_TAP, target, new_value, 4'hF));
        snapshot_wait(1);
        check(seen_rsp.size() == 1 && seen_rsp[0].status == expected, "TAP atomic: status");
        check_snapshot_kept("TAP atomic", round, words, last_tap_grant_cycle, "TAP write");
        apb_read_checked(target, "TAP atomic read back");
      end
    endtask

    // APB random traffic while the TAP works on a partition of its own
    task automatic test_mixed(int tap_count);
      bit [15:0] list[$];
      bit [15:0] addr;
      bit tap_done;
      int tap_partition;
      int apb_count;
      bit [ENTRY_BITS-1:0] entry;
      $display("[access] APB random traffic beside TAP accesses");
      address_list(list, 1);
      clear_seen();
      tap_partition = NUM_PARTITIONS - 1;
      tap_done = 0;
      apb_count = 0;
      fork
        begin
          for (int index = 0; index < tap_count; index++) begin
            case (index % 4)
              0:
              tap_write_checked(a_window(tap_partition, W_CHAIN_MASK + 4 * (index % 2)), $urandom,
                                "mixed TAP");
              1:
              tap_read_checked(a_window(tap_partition, W_CHAIN_MASK + 4 * (index % 2)),
                               "mixed TAP");
              2: begin
                entry = random_entry();
                for (int part = 0; part < 5; part++) begin
                  tap_write_checked(a_table(tap_partition, index % 16, part), entry[32*part+:32],
                                    "mixed TAP table");
                end
              end
              default:
              tap_read_checked(a_table(tap_partition, (index - 1) % 16, 4), "mixed TAP table");
            endcase
          end
          tap_done = 1;
        end
        begin
          while (!tap_done) begin
            addr = list[$urandom_range(list.size()-1, 0)];
            if ((addr >= a_window(
                    tap_partition, 0
                ) && addr < a_window(
                    tap_partition, 256
                )) || addr >= a_table(
                    tap_partition, 0, 0
                ) || addr == A_LOCK) begin
              continue;
            end
            if ($urandom_range(1, 0) == 0) begin
              apb_write_checked(addr, $urandom, ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF,
                                "mixed APB");
              check(apb.last_waits == 1, $sformatf("mixed: write waits %0d", apb.last_waits));
            end else begin
              apb_read_checked(addr, "mixed APB");
              check(apb.last_waits == 2, $sformatf("mixed: read waits %0d", apb.last_waits));
            end
            apb_count++;
          end
        end
      join
      $display("[access] %0d APB accesses beside %0d TAP accesses", apb_count, tap_count);
      repeat (4) @(negedge vif.clk);
      check_pulses("mixed");
      check_outputs("mixed");
      clear_running();
    endtask

    task automatic run();
      fork
        count_cycles();
        monitor();
      join_none
      initial_reset();

      // Power-up alone, run for many start states
      if ($test$plusargs("power_up_only")) begin
        test_tap_power_up();
        report_result();
        return;
      end

      test_reset_values();
      test_random_apb(1500);
      test_tap_basic();
      test_same_cycle();
      test_table_interleave();
      test_partial_strobe();
      test_snapshot_crc();
      test_config_errors();
      test_snapshot_atomic();
      test_window_port();
      test_snapshot_tap();
      test_se_depth();
      test_prefetch_interleave();
      test_mixed(16);
      test_warm_reset();
      test_commit_after_reset();
      test_apb_warm_reset_sweep(8);
      test_snapshot_warm_reset();
      test_tap_reset();
      test_tap_warm_reset_edge();
      test_tap_unfreeze_edges();
      test_tap_por();
      test_tap_refused_thaw();
      test_tap_por_in_flight();
      test_tap_warm_reset_sweep(48);
      test_random_apb(500);
      test_lock();
      report_result();
    endtask

    task automatic report_result();
      repeat (10) @(negedge vif.clk);
      $display("[access] %0d checks, %0d errors", checks, errors);
      if (errors == 0 && checks > 0) begin
        $display("PASS: access unit testbench");
      end else begin
        $display("FAIL: access unit testbench");
        $fatal(1, "access unit testbench failed");
      end
    endtask
  endclass

endpackage
