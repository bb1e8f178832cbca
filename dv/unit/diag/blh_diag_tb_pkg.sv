// Diag testbench classes

package blh_diag_tb_pkg;

  import blh_build_pkg::*;
  import blh_pkg::*;

  localparam int unsigned P = NUM_PARTITIONS;

  `include "blh_unit_random.svh"

  function automatic logic [3:0] lowest_set(input logic [MAX_INTERVALS-1:0] bitmap);
    for (int unsigned index = 0; index < MAX_INTERVALS; index++) begin
      if (bitmap[index]) begin
        return 4'(index);
      end
    end
    return 4'd0;
  endfunction

  // Traffic knobs
  class diag_knobs;
    int unsigned record_percent = 5;
    int unsigned pop_percent = 40;
    int unsigned drop_percent = 1;
    int unsigned end_percent = 1;
    int unsigned sched_end_percent = 2;
    int unsigned fault_ready_percent = 50;
    int unsigned rerun_percent = 1;
    int unsigned rerun_min = 5;
    int unsigned rerun_max = 60;
    int unsigned overflow_percent = 10;
    int unsigned ignore_grant_percent = 10;
    int unsigned clear_percent = 5;
  endclass

  // One slice as Diag sees it through the fabric
  class diag_slice;
    typedef enum {
      RERUN_NONE,
      RERUN_WANTED,
      RERUN_RUNNING
    } rerun_e;

    int unsigned part;
    diag_knobs knobs;
    int unsigned next_pattern;
    blh_fail_record_t outbox[$];
    rerun_e rerun;
    int unsigned rerun_left;
    int unsigned grants;
    int unsigned requests;
    int unsigned overflows;
    int unsigned abandoned;
    int unsigned cooldown;
    blh_slice_status_t status;

    function new(int unsigned part, diag_knobs knobs);
      this.part = part;
      this.knobs = knobs;
      next_pattern = 0;
      rerun = RERUN_NONE;
      grants = 0;
      requests = 0;
      overflows = 0;
      abandoned = 0;
      cooldown = 0;
    endfunction

    // Make the next record of this slice, numbered in its pattern field
    function blh_fail_record_t make_record();
      blh_fail_record_t record;
      record.kind = blh_record_kind_e'(chance(50));
      record.partition = PART_W'(part);
      record.interval = INTERVAL_W'(draw(0, 15));
      record.pattern = PATTERN_W'(next_pattern);
      record.expected = {$urandom, $urandom};
      record.actual = {$urandom, $urandom};
      next_pattern++;
      return record;
    endfunction

    // Step rerun behaviour; grant is the slice-side copy
    function void step(logic grant, bit allow_end, ref blh_slice_done_t done);
      status.rerun_req = 1'b0;
      status.rerun_active = 1'b0;
      status.record_dropped = chance(knobs.drop_percent);
      done = '0;
      case (rerun)
        RERUN_NONE: begin
          if (cooldown != 0) begin
            cooldown--;
          end else if (chance(knobs.rerun_percent)) begin
            rerun = RERUN_WANTED;
            requests++;
          end
        end
        RERUN_WANTED: begin
          if (grant) begin
            grants++;
            rerun = RERUN_RUNNING;
            rerun_left = draw(knobs.rerun_min, knobs.rerun_max);
          end else if (chance(knobs.ignore_grant_percent) && chance(5)) begin
            rerun = RERUN_NONE;
            abandoned++;
          end
        end
        default: begin
          if (grant) begin
            $display("ERROR: slice %0d granted while its rerun runs", part);
          end
          if (rerun_left != 0) begin
            rerun_left--;
          end else begin
            rerun = RERUN_NONE;
            if (allow_end && chance(knobs.overflow_percent)) begin
              cooldown = 50;
              done.valid = 1'b1;
              done.result = RESULT_FAIL;
              done.fail_bitmap = 16'h0100;
              done.diag_overflow = 1'b1;
              overflows++;
            end
          end
        end
      endcase
      status.rerun_req = (rerun == RERUN_WANTED);
      status.rerun_active = (rerun == RERUN_RUNNING);
    endfunction
  endclass

  `include "blh_diag_env.svh"

endpackage
