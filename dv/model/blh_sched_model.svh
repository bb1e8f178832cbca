// Scheduler model

// Input to the scheduler that the DUT sees up to K cycles late
class blh_sched_input;
  typedef enum int {
    IN_REQUEST,
    IN_ABORT,
    IN_BUDGET,
    IN_COST,
    IN_PRIO,
    IN_UPDATE_MASK,
    IN_HOLD_LIMIT,
    IN_FAULTED,
    IN_RECOVERING,
    IN_REPORT_TAKEN,
    IN_STOPPED
  } kind_e;

  kind_e kind;
  int unsigned stream;
  int unsigned partition;
  longint unsigned value;
  longint unsigned cycle;
  int unsigned id;

  function new(kind_e kind, int unsigned partition, longint unsigned value, longint unsigned cycle,
               int unsigned id);
    this.kind = kind;
    this.partition = partition;
    this.value = value;
    this.cycle = cycle;
    this.id = id;
  endfunction
endclass

// Scheduler state as the DUT may see it, with the inputs it has not seen yet
class blh_sched_world;
  int unsigned parts;
  longint unsigned budget;
  longint unsigned enforced;
  longint unsigned hold_limit;
  longint unsigned cost[];
  int unsigned prio[];
  bit update_mask[];
  bit pending[];
  int unsigned pending_class[];
  bit running[];
  bit started[];
  bit held[];
  bit stopped[];
  bit abort_seen[];
  bit cancel_due[];
  bit report_pending[];
  bit faulted[];
  bit recovering[];
  // Faulted until its recover exit ends, although the flag falls at the
  // recover command (Timeouts)
  bit recover_due[];
  bit budget_ending[];

  // A request merged into a pending bit that the DUT may already be refusing
  bit request_behind[];
  longint unsigned run_cost[];
  int unsigned run_class[];
  longint unsigned hold_age[];
  longint unsigned cancel_age[];
  // Cycles for which an admission, a refusal or a hold has been due without
  // one taking place; not part of the state compared when merging worlds
  longint unsigned admit_due_age;
  longint unsigned refuse_due_age;
  longint unsigned hold_due_age;
  // Cycles since each partition could last be refused for budget; a burst
  // of ends leaves one per cycle, so a refusal can be reported that late.
  // Past the refusal window the age reads '1, so that states merge again.
  longint unsigned refusable_age[];
  // A refusal taken as decided whose end has not shown yet
  bit refusal_owed[];
  blh_sched_input unseen[$];
  // Partition whose own state refused the last admission or resume, -1 if
  // none; not part of the state
  int blocker = -1;

  function new(int unsigned parts);
    this.parts = parts;
    cost = new[parts];
    prio = new[parts];
    update_mask = new[parts];
    pending = new[parts];
    pending_class = new[parts];
    running = new[parts];
    started = new[parts];
    held = new[parts];
    stopped = new[parts];
    abort_seen = new[parts];
    cancel_due = new[parts];
    report_pending = new[parts];
    faulted = new[parts];
    recovering = new[parts];
    recover_due = new[parts];
    budget_ending = new[parts];
    request_behind = new[parts];
    run_cost = new[parts];
    run_class = new[parts];
    hold_age = new[parts];
    cancel_age = new[parts];
    refusable_age = new[parts];
    foreach (refusable_age[p]) refusable_age[p] = '1;
    refusal_owed = new[parts];
    budget = 'hFFFF;
    enforced = 'hFFFF;
    hold_limit = 64'hFFFF_FFFF;
  endfunction

  function blh_sched_world copy();
    copy = new(parts);
    copy.budget = budget;
    copy.enforced = enforced;
    copy.hold_limit = hold_limit;
    copy.cost = cost;
    copy.prio = prio;
    copy.update_mask = update_mask;
    copy.pending = pending;
    copy.pending_class = pending_class;
    copy.running = running;
    copy.started = started;
    copy.held = held;
    copy.stopped = stopped;
    copy.abort_seen = abort_seen;
    copy.cancel_due = cancel_due;
    copy.report_pending = report_pending;
    copy.faulted = faulted;
    copy.recovering = recovering;
    copy.recover_due = recover_due;
    copy.budget_ending = budget_ending;
    copy.request_behind = request_behind;
    copy.run_cost = run_cost;
    copy.run_class = run_class;
    copy.hold_age = hold_age;
    copy.cancel_age = cancel_age;
    copy.admit_due_age = admit_due_age;
    copy.refuse_due_age = refuse_due_age;
    copy.hold_due_age = hold_due_age;
    copy.refusable_age = refusable_age;
    copy.refusal_owed = refusal_owed;
    copy.unseen = unseen;
  endfunction

  // Partition fields packed into one word
  protected function longint unsigned packed_fields(int unsigned p);
    return {
      cost[p][15:0],
      run_cost[p][15:0],
      4'(prio[p]),
      4'(pending_class[p]),
      4'(run_class[p]),
      update_mask[p],
      pending[p],
      running[p],
      started[p],
      held[p],
      stopped[p],
      abort_seen[p],
      cancel_due[p],
      report_pending[p],
      faulted[p],
      recovering[p],
      recover_due[p],
      budget_ending[p],
      request_behind[p],
      refusal_owed[p]
    };
  endfunction

  protected static function longint unsigned mix(longint unsigned hash, longint unsigned value);
    return (hash ^ value) * 64'h0000_0100_0000_01B3;
  endfunction

  // Whether a late refusal of p may still end its request
  function bit refusal_open(int unsigned p);
    return refusable_age[p] != '1;
  endfunction

  // Hash of the state, to merge equal worlds. The age of an open refusal
  // window and of a cancel waiting for its end are left out, see absorb.
  function longint unsigned hash();
    hash = 64'hCBF2_9CE4_8422_2325;
    hash = mix(hash, budget);
    hash = mix(hash, enforced);
    hash = mix(hash, hold_limit);
    for (int unsigned p = 0; p < parts; p++) begin
      hash = mix(hash, packed_fields(p));
      hash = mix(hash, 64'(refusal_open(p)));
      hash = mix(hash, hold_age[p]);
    end
    foreach (unseen[i]) hash = mix(hash, unseen[i].id);
  endfunction

  // Return 1 if both worlds hold the same state, apart from the ages that
  // absorb joins
  function bit same(blh_sched_world other);
    if (budget != other.budget || enforced != other.enforced || hold_limit != other.hold_limit) begin
      return 0;
    end
    for (int unsigned p = 0; p < parts; p++) begin
      if (packed_fields(
              p
          ) != other.packed_fields(
              p
          ) || hold_age[p] != other.hold_age[p] || refusal_open(
              p
          ) != other.refusal_open(
              p
          )) begin
        return 0;
      end
    end
    if (unseen.size() != other.unseen.size()) return 0;
    foreach (unseen[i]) if (unseen[i].id != other.unseen[i].id) return 0;
    return 1;
  endfunction

  // Join a world that is the same as this one. Their refusal windows and
  // cancel waits differ only by when each took the input that opened them,
  // within the input latency, so keep the youngest age, which accepts a late
  // end longest. Counting them apart multiplied the states per partition.
  function void absorb(blh_sched_world other);
    for (int unsigned p = 0; p < parts; p++) begin
      if (other.refusable_age[p] < refusable_age[p]) refusable_age[p] = other.refusable_age[p];
      if (other.cancel_age[p] < cancel_age[p]) cancel_age[p] = other.cancel_age[p];
    end
  endfunction

  // Sum of the costs that count against the budget
  function longint unsigned counted();
    counted = 0;
    for (int unsigned p = 0; p < parts; p++) begin
      if (running[p] && !(held[p] && stopped[p])) counted += run_cost[p];
    end
  endfunction

  // Sum of the costs of runs not held
  function longint unsigned unheld();
    unheld = 0;
    for (int unsigned p = 0; p < parts; p++) if (running[p] && !held[p]) unheld += run_cost[p];
  endfunction

  // Cycles after the last chance of a refusal in which its end may still show
  function longint unsigned refusal_window();
    return parts + 8;
  endfunction

  function bit decrease_pending();
    return budget < enforced;
  endfunction

  // Priority rank, lower is better: class, then prio (3 highest)
  function int unsigned pending_rank(int unsigned p);
    return 4 * pending_class[p] + (3 - prio[p]);
  endfunction

  function int unsigned run_rank(int unsigned p);
    return 4 * run_class[p] + (3 - prio[p]);
  endfunction

  // A held run that ends for budget or by abort never resumes, so it blocks
  // nothing (Budget: such a run ends through the abort exit)
  function bit resumable(int unsigned q);
    return held[q] && !abort_seen[q] && !budget_ending[q] && run_cost[q] <= budget &&
        hold_age[q] < hold_limit;
  endfunction

  // Eligible pending partition that competes for admission
  function bit contender(int unsigned p);
    return pending[p] && !running[p] && !faulted[p] && !recovering[p] && !recover_due[p] &&
        !report_pending[p] && !update_mask[p] && cost[p] <= budget;
  endfunction

  // Enforce an increase at once and a decrease once the counted sum fits
  function void settle();
    if (budget >= enforced || counted() <= budget) enforced = budget;
  endfunction

  // Apply one input as seen by the DUT; extra worlds for unspecified outcomes
  function void apply(blh_sched_input item, ref blh_sched_world extra[$]);
    int unsigned p = item.partition;
    case (item.kind)
      blh_sched_input::IN_REQUEST: begin
        if (pending[p] && !running[p] && cost[p] > budget) request_behind[p] = 1;
        if (!pending[p] || item.value < pending_class[p]) pending_class[p] = int'(item.value);
        pending[p] = 1;
      end
      blh_sched_input::IN_ABORT: begin
        if (running[p]) begin
          abort_seen[p] = 1;
          // Whether the abort also cancels a request queued behind the run
          // is open, so keep both outcomes; a cancel may give its own done
          if (pending[p]) begin
            blh_sched_world cleared = copy();
            cleared.pending[p] = 0;
            cleared.cancel_due[p] = 1;
            cleared.cancel_age[p] = 0;
            extra.push_back(cleared);
          end
        end else if (pending[p]) begin
          pending[p] = 0;
          cancel_due[p] = 1;
          cancel_age[p] = 0;
        end
      end
      blh_sched_input::IN_BUDGET: begin
        // One event may apply a request and a later budget raise together, so
        // no tick sees the request under the old budget. The DUT may already
        // have refused it on that budget, with the end still on its way, so
        // keep a world in which the refusal was decided.
        for (int unsigned q = 0; q < parts; q++) begin
          if (pending[q] && !running[q] && cost[q] > budget && cost[q] <= item.value) begin
            blh_sched_world refused = copy();
            refused.pending[q] = 0;
            refused.request_behind[q] = 0;
            refused.refusable_age[q] = 0;
            refused.refusal_owed[q] = 1;
            refused.budget = item.value;
            extra.push_back(refused);
            refusable_age[q] = 0;
          end
        end
        budget = item.value;
      end
      blh_sched_input::IN_COST: cost[p] = item.value;
      blh_sched_input::IN_PRIO: prio[p] = int'(item.value);
      blh_sched_input::IN_UPDATE_MASK: foreach (update_mask[q]) update_mask[q] = item.value[q];
      blh_sched_input::IN_HOLD_LIMIT: hold_limit = item.value;
      blh_sched_input::IN_FAULTED: begin
        faulted[p] = item.value[0];
        if (item.value[0]) recover_due[p] = 1;
      end
      blh_sched_input::IN_RECOVERING: recovering[p] = item.value[0];
      blh_sched_input::IN_REPORT_TAKEN: report_pending[p] = 0;
      blh_sched_input::IN_STOPPED: if (held[p]) stopped[p] = 1;
      default: ;
    endcase
    settle();
    foreach (extra[i]) extra[i].settle();
  endfunction

  // Reason why the DUT may not admit p now, '' if it may
  function string admit_error(int unsigned p);
    blocker = -1;
    if (!pending[p]) return "not pending";
    if (running[p]) return "already admitted";
    if (faulted[p] || recovering[p] || recover_due[p]) return "faulted or recovering";
    if (report_pending[p]) return "fault report not taken";
    if (update_mask[p]) return "update mask set";
    if (cost[p] > budget) return "cost above budget, must end with BUDGET";
    if (decrease_pending()) return "budget decrease pending";
    if (counted() + cost[p] > enforced) return "does not fit the budget";
    for (int unsigned q = 0; q < parts; q++) begin
      if (q != p && contender(q) && pending_rank(q) < pending_rank(p)) begin
        blocker = q;
        return $sformatf("partition %0d has priority", q);
      end
      if (resumable(
              q
          ) && run_rank(
              q
          ) <= pending_rank(
              p
          ) && (!stopped[q] || counted() + run_cost[q] <= enforced)) begin
        blocker = q;
        return $sformatf("held run %0d resumes first", q);
      end
    end
    return "";
  endfunction

  function void admit(int unsigned p);
    pending[p] = 0;
    request_behind[p] = 0;
    running[p] = 1;
    started[p] = 0;
    held[p] = 0;
    stopped[p] = 0;
    abort_seen[p] = 0;
    budget_ending[p] = 0;
    run_cost[p] = cost[p];
    run_class[p] = pending_class[p];
    admit_due_age = 0;
    settle();
  endfunction

  // Age the obligations that the DUT must meet within the slack
  function void age_obligations();
    bit admit_due = 0;
    bit refuse_due = 0;
    for (int unsigned p = 0; p < parts; p++) begin
      if (admit_error(p) == "") admit_due = 1;
      if (pending[p] && !running[p] && cost[p] > budget) begin
        refuse_due = 1;
        refusable_age[p] = 0;
      end else if (refusable_age[p] < refusal_window()) begin
        refusable_age[p]++;
      end else begin
        refusable_age[p] = '1;
      end
    end
    admit_due_age  = admit_due ? admit_due_age + 1 : 0;
    refuse_due_age = refuse_due ? refuse_due_age + 1 : 0;
    hold_due_age   = unheld() > budget ? hold_due_age + 1 : 0;
  endfunction

  // Whether a refusal taken as decided has let its window pass without an end
  function bit refusal_lost();
    for (int unsigned p = 0; p < parts; p++) begin
      if (refusal_owed[p] && refusable_age[p] == '1) return 1;
    end
    return 0;
  endfunction

  function string hold_error(int unsigned p);
    if (!running[p]) return "not running";
    if (held[p]) return "already held";
    if (unheld() <= budget) return "the runs not held fit the budget";
    for (int unsigned q = 0; q < parts; q++) begin
      if (q != p && running[q] && !held[q] && run_rank(q) > run_rank(p)) begin
        return $sformatf("run %0d has lower priority", q);
      end
    end
    return "";
  endfunction

  function void hold(int unsigned p);
    held[p] = 1;
    stopped[p] = 0;
    hold_age[p] = 0;
    hold_due_age = 0;
    settle();
  endfunction

  function string resume_error(int unsigned p);
    blocker = -1;
    if (!running[p] || !held[p]) return "not held";
    if (decrease_pending()) return "budget decrease pending";
    if (stopped[p] && counted() + run_cost[p] > enforced) return "does not fit the budget";
    if (!stopped[p] && unheld() + run_cost[p] > budget) return "does not fit the budget";
    for (int unsigned q = 0; q < parts; q++) begin
      if (q != p && resumable(
              q
          ) && run_rank(
              q
          ) < run_rank(
              p
          ) && (!stopped[q] || counted() + run_cost[q] <= enforced)) begin
        blocker = q;
        return $sformatf("held run %0d has priority", q);
      end
    end
    return "";
  endfunction

  function void resume(int unsigned p);
    held[p] = 0;
    stopped[p] = 0;
    hold_age[p] = 0;
    settle();
  endfunction

  // The scheduler ends a held run for budget
  function string budget_abort_error(int unsigned p, int unsigned slack);
    if (!running[p]) return "not running";
    if (!held[p]) return "budget end of a run not held";
    if (run_cost[p] <= budget && hold_age[p] + slack < hold_limit) begin
      return "budget end while neither held too long nor above budget";
    end
    return "";
  endfunction

  function string start_error(int unsigned p);
    if (!running[p]) return "not admitted";
    if (started[p]) return "already started";
    if (abort_seen[p]) return "aborted during the snapshot";
    return "";
  endfunction

  function string end_error(int unsigned p, int unsigned result, bit admitted, int unsigned slack);
    if (admitted) begin
      if (!running[p]) begin
        if ((faulted[p] || recovering[p] || recover_due[p]) && (result == 7 || result == 8)) begin
          return "";
        end
        return "not running";
      end
      if (result == 2 && !abort_seen[p]) return "ABORTED without an abort";
      if (result == 3 && run_cost[p] <= budget && !(held[p] && hold_age[p] + slack >= hold_limit)) begin
        return "BUDGET while neither held too long nor above budget";
      end
      if (result == 15) return "NONE is not a run result";
      return "";
    end
    if (running[p] && !cancel_due[p]) begin
      if ((faulted[p] || recovering[p] || recover_due[p]) && (result == 7 || result == 8))
        return "";
      return "run in progress ended as not admitted";
    end
    if (result == 2 && cancel_due[p]) return "";
    if (result == 3 && pending[p] && cost[p] > budget) return "";
    if (result == 3 && refusable_age[p] <= refusal_window()) return "";
    if ((faulted[p] || recovering[p] || recover_due[p]) && (result == 7 || result == 8)) return "";
    return "no cancelled request or budget refusal to end";
  endfunction

  function void finish(int unsigned p, int unsigned result, bit admitted);
    if (admitted && running[p]) begin
      running[p] = 0;
      started[p] = 0;
      held[p] = 0;
      stopped[p] = 0;
      abort_seen[p] = 0;
      budget_ending[p] = 0;
      hold_age[p] = 0;
      if (result != 0) report_pending[p] = 1;
    end else if (result == 2 && cancel_due[p]) begin
      cancel_due[p] = 0;
      cancel_age[p] = 0;
    end else if (result == 3 && pending[p]) begin
      pending[p] = 0;
      refuse_due_age = 0;
    end else if (result == 7 || result == 8) begin
      // A RESET_TIMEOUT end kept through a warm reset leaves p faulted
      report_pending[p] = 1;
      recover_due[p] = (result == 7) && faulted[p];
    end
    if (!admitted && result == 3) begin
      refusable_age[p] = '1;
      refusal_owed[p] = 0;
    end
    request_behind[p] = 0;
    settle();
  endfunction
endclass

// Transaction-level scheduler model. Call the input methods when the
// testbench drives an input, tick once per clk cycle after the cycle's
// calls, and every on_* method when the DUT shows that event; each returns
// '' when the event is legal and a reason otherwise. Inputs may reach the
// DUT up to K cycles late, so the model keeps every state the DUT may see.
// Call tick from a process that lets simulation time pass, because the
// simulator frees dropped states only between time steps.
class blh_sched_model;
  typedef blh_sched_world blh_world_queue_t[$];

  // Requests and aborts of one partition reach the DUT in port order when 1,
  // else in order per request class and per abort source only
  bit strict_order = 1;
  localparam int unsigned STREAMS = 9;
  localparam int unsigned PRIO_STREAM = 8;

  // Cycles after which a priority write ranks every decision, or -1 to let
  // it act anywhere within K cycles like the other register writes
  int prio_latency = -1;

  // Caps on the states kept and on the variants of one state per event
  int unsigned max_worlds = 4096;
  int unsigned max_expand = 1024;
  // Extra cycles allowed for the hold limit and progress checks, and for the
  // end of a cancelled request
  int unsigned slack = 64;
  int unsigned cancel_slack = 64;

  int unsigned parts;
  int unsigned latency;
  longint unsigned cycle;
  int unsigned next_id;
  int unsigned overflows;
  int unsigned peak_worlds;
  bit refusal_missing;

  protected blh_sched_world worlds[$];
  protected longint unsigned abort_cycle[];
  protected longint unsigned counted_history[$];

  // K is the most cycles between an input and the DUT acting on it
  function new(int unsigned parts = blh_build_pkg::NUM_PARTITIONS, int unsigned latency = 4);
    blh_sched_world world = new(parts);
    this.parts   = parts;
    this.latency = latency;
    abort_cycle  = new[parts];
    foreach (abort_cycle[p]) abort_cycle[p] = '1;
    worlds.push_back(world);
  endfunction

  // Independent copy, to try an event without changing this model
  function blh_sched_model copy();
    copy = new(parts, latency);
    copy.max_worlds = max_worlds;
    copy.max_expand = max_expand;
    copy.strict_order = strict_order;
    copy.prio_latency = prio_latency;
    copy.slack = slack;
    copy.cancel_slack = cancel_slack;
    copy.cycle = cycle;
    copy.next_id = next_id;
    copy.overflows = overflows;
    copy.peak_worlds = peak_worlds;
    copy.refusal_missing = refusal_missing;
    copy.abort_cycle = abort_cycle;
    copy.counted_history = counted_history;
    copy.worlds.delete();
    foreach (worlds[i]) copy.worlds.push_back(worlds[i].copy());
  endfunction

  // Set the live registers at once, as after reset
  function void configure(longint unsigned budget, int unsigned cost[], int unsigned prio[],
                          bit [63:0] update_mask, longint unsigned hold_limit);
    foreach (worlds[i]) begin
      worlds[i].budget = budget;
      worlds[i].enforced = budget;
      worlds[i].hold_limit = hold_limit;
      for (int unsigned p = 0; p < parts; p++) begin
        worlds[i].cost[p] = cost[p];
        worlds[i].prio[p] = prio[p];
        worlds[i].update_mask[p] = update_mask[p];
      end
      worlds[i].settle();
    end
  endfunction

  protected function void add_input(blh_sched_input::kind_e kind, int unsigned partition,
                                    longint unsigned value);
    blh_sched_input item = new(kind, partition, value, cycle, next_id++);

    // Pick the stream whose order the DUT keeps
    case (kind)
      blh_sched_input::IN_REQUEST: item.stream = strict_order ? STREAMS + partition : int'(value);
      blh_sched_input::IN_ABORT: item.stream = strict_order ? STREAMS + partition : 3 + int'(value);
      blh_sched_input::IN_PRIO: item.stream = (prio_latency >= 0) ? PRIO_STREAM : 5;
      blh_sched_input::IN_REPORT_TAKEN: item.stream = 6;
      blh_sched_input::IN_STOPPED, blh_sched_input::IN_FAULTED, blh_sched_input::IN_RECOVERING: begin
        item.stream = 7;
      end
      default: item.stream = 5;
    endcase
    foreach (worlds[i]) worlds[i].unseen.push_back(item);
    if (latency == 0) force_seen();
  endfunction

  // Request from class 0 (safety manager), 1 (software) or 2 (timer)
  function void request(int unsigned p, int unsigned request_class);
    if (abort_cycle[p] == cycle) return;
    add_input(blh_sched_input::IN_REQUEST, p, request_class);
  endfunction

  // Abort from the safety manager, or from CMD_ABORT when software is 1; a
  // request for p in the same cycle is dropped
  function void abort(int unsigned p, bit software = 0);
    abort_cycle[p] = cycle;
    foreach (worlds[i]) begin
      foreach (worlds[i].unseen[j]) begin
        if (worlds[i].unseen[j].kind == blh_sched_input::IN_REQUEST &&
            worlds[i].unseen[j].partition == p && worlds[i].unseen[j].cycle == cycle) begin
          worlds[i].unseen.delete(j);
          break;
        end
      end
    end
    add_input(blh_sched_input::IN_ABORT, p, software);
  endfunction

  // Live register writes
  function void budget_write(longint unsigned budget);
    add_input(blh_sched_input::IN_BUDGET, 0, budget);
  endfunction

  function void cost_write(int unsigned p, int unsigned cost);
    add_input(blh_sched_input::IN_COST, p, cost);
  endfunction

  function void prio_write(int unsigned p, int unsigned prio);
    add_input(blh_sched_input::IN_PRIO, p, prio);
  endfunction

  function void update_mask_write(bit [63:0] mask);
    // One register, so the scheduler sees every bit of a write at once
    add_input(blh_sched_input::IN_UPDATE_MASK, 0, mask);
  endfunction

  function void hold_limit_write(longint unsigned limit);
    add_input(blh_sched_input::IN_HOLD_LIMIT, 0, limit);
  endfunction

  // Slice and Diag status seen by the scheduler
  function void set_faulted(int unsigned p, bit value);
    add_input(blh_sched_input::IN_FAULTED, p, value);
  endfunction

  function void set_recovering(int unsigned p, bit value);
    add_input(blh_sched_input::IN_RECOVERING, p, value);
  endfunction

  function void report_taken(int unsigned p);
    add_input(blh_sched_input::IN_REPORT_TAKEN, p, 0);
  endfunction

  // Slice reports that a held run has stopped; returns '' if p may stop
  function string on_stopped(int unsigned p);
    bit possible = 0;
    foreach (worlds[i]) if (worlds[i].held[p]) possible = 1;
    add_input(blh_sched_input::IN_STOPPED, p, 0);
    return possible ? "" : $sformatf("partition %0d stopped while not held", p);
  endfunction

  // Whether an input has reached the DUT for certain: after K cycles, or
  // after exactly the priority latency for a priority write that has one
  protected function bit seen_now(blh_sched_input item);
    if (item.stream == PRIO_STREAM) return cycle - item.cycle >= longint'(prio_latency);
    return cycle - item.cycle >= latency;
  endfunction

  // Apply every input that has reached the DUT for certain to every world
  protected function void force_seen();
    blh_sched_world next[$];
    bit due = 0;
    foreach (worlds[i]) begin
      foreach (worlds[i].unseen[j]) if (seen_now(worlds[i].unseen[j])) due = 1;
    end
    if (!due) return;
    foreach (worlds[i]) begin
      blh_sched_world variant[$];
      blh_sched_input keep[$];
      variant.push_back(worlds[i]);
      foreach (worlds[i].unseen[j]) begin
        if (seen_now(worlds[i].unseen[j])) begin
          blh_sched_world extra[$];
          foreach (variant[v]) variant[v].apply(worlds[i].unseen[j], extra);
          foreach (extra[e]) variant.push_back(extra[e]);
        end else begin
          keep.push_back(worlds[i].unseen[j]);
        end
      end
      foreach (variant[v]) begin
        variant[v].unseen = keep;
        next.push_back(variant[v]);
      end
    end
    worlds = merge(next);
  endfunction

  // Drop equal worlds and cap their number
  protected function blh_world_queue_t merge(blh_sched_world candidates[$]);
    blh_world_queue_t buckets[longint unsigned];
    blh_sched_world kept[$];
    foreach (candidates[i]) begin
      longint unsigned hash = candidates[i].hash();
      bit duplicate = 0;
      if (buckets.exists(hash)) begin
        foreach (buckets[hash][j]) begin
          if (!duplicate && buckets[hash][j].same(candidates[i])) begin
            buckets[hash][j].absorb(candidates[i]);
            duplicate = 1;
          end
        end
      end
      if (!duplicate) begin
        if (kept.size() < max_worlds) begin
          kept.push_back(candidates[i]);
          buckets[hash].push_back(candidates[i]);
        end else begin
          overflows++;
        end
      end
    end
    if (kept.size() > peak_worlds) peak_worlds = kept.size();
    return kept;
  endfunction

  // Drop the states that took a cancel or a refusal as decided whose end
  // never came, as long as other states remain. A cancel that no state
  // explains lapses, and the testbench's cancel deadline reports it. A
  // refusal that no state explains is reported by check_progress.
  protected function void drop_unfulfilled(bit lapsed[]);
    blh_sched_world kept[$];
    blh_sched_world lapsed_only[$];
    foreach (worlds[i]) begin
      if (!worlds[i].refusal_lost()) begin
        if (!lapsed[i]) kept.push_back(worlds[i]);
        else lapsed_only.push_back(worlds[i]);
      end
    end
    if (kept.size() == 0) kept = lapsed_only;
    if (kept.size() == 0) begin
      refusal_missing = 1;
      foreach (worlds[i]) worlds[i].refusal_owed = new[parts];
      return;
    end
    if (kept.size() != worlds.size()) worlds = kept;
  endfunction

  // Advance one clk cycle
  function void tick();
    longint unsigned low = '1;
    bit lapsed[] = new[worlds.size()];
    cycle++;
    // Age holds, and let a cancel that gave no done lapse after its slack
    foreach (worlds[i]) begin
      for (int unsigned p = 0; p < parts; p++) begin
        if (worlds[i].held[p]) worlds[i].hold_age[p]++;
        if (p == 0) worlds[i].age_obligations();
        if (worlds[i].cancel_due[p] && ++worlds[i].cancel_age[p] > cancel_slack) begin
          worlds[i].cancel_due[p] = 0;
          worlds[i].cancel_age[p] = 0;
          lapsed[i] = 1;
        end
      end
    end
    drop_unfulfilled(lapsed);
    force_seen();
    foreach (worlds[i]) if (worlds[i].counted() < low) low = worlds[i].counted();
    counted_history.push_back(low);
    while (counted_history.size() > latency + 2) void'(counted_history.pop_front());
  endfunction

  // Worlds that may have seen some of their unseen inputs. Inputs of one
  // stream reach the DUT in order, so each stream contributes a prefix.
  protected function void expand(blh_sched_world world, ref blh_sched_world out[$]);
    bit relevant[] = new[STREAMS + parts];
    foreach (relevant[i]) relevant[i] = 1;
    expand_streams(world, relevant, out);
  endfunction

  // As expand, with the streams not marked relevant left unseen. Leaving a
  // stream unseen keeps every later outcome open, because its inputs are
  // applied by force_seen or by the next expansion that needs them. Priority
  // writes with a latency of their own are applied only by force_seen.
  protected function void expand_streams(blh_sched_world world, bit relevant[],
                                         ref blh_sched_world out[$]);
    int unsigned stream_size[] = new[STREAMS + parts];
    int unsigned rank[$];
    longint unsigned combinations = 1;
    foreach (stream_size[i]) stream_size[i] = 0;
    foreach (world.unseen[j]) begin
      int unsigned stream = world.unseen[j].stream;
      rank.push_back(stream_size[stream]);
      if (relevant[stream] && (stream != PRIO_STREAM)) stream_size[stream]++;
    end
    foreach (stream_size[i]) combinations *= stream_size[i] + 1;
    if (combinations > max_expand) begin
      overflows++;
      combinations = max_expand;
    end

    for (longint unsigned combination = 0; combination < combinations; combination++) begin
      int unsigned prefix[] = new[STREAMS + parts];
      longint unsigned rest = combination;
      blh_sched_world variant[$];
      blh_sched_input keep[$];
      bit take[];
      foreach (prefix[i]) begin
        prefix[i] = int'(rest % (stream_size[i] + 1));
        rest /= stream_size[i] + 1;
      end
      take = new[world.unseen.size()];
      foreach (world.unseen[j]) begin
        take[j] = relevant[world.unseen[j].stream] && rank[j] < prefix[world.unseen[j].stream];
      end

      // A budget write reaches the DUT in step with the requests, so every
      // request from an earlier cycle is seen before it, and with it the
      // inputs ahead of that request in its own stream
      foreach (world.unseen[j]) begin
        if (take[j] && world.unseen[j].kind == blh_sched_input::IN_BUDGET) begin
          foreach (world.unseen[i]) begin
            if (world.unseen[i].kind == blh_sched_input::IN_REQUEST &&
                world.unseen[i].cycle < world.unseen[j].cycle) begin
              for (int unsigned k = 0; k <= i; k++) begin
                if (world.unseen[k].stream == world.unseen[i].stream) take[k] = 1;
              end
            end
          end
        end
      end

      variant.push_back(world.copy());
      foreach (world.unseen[j]) begin
        if (take[j]) begin
          blh_sched_world extra[$];
          foreach (variant[v]) variant[v].apply(world.unseen[j], extra);
          foreach (extra[e]) variant.push_back(extra[e]);
        end else begin
          keep.push_back(world.unseen[j]);
        end
      end
      foreach (variant[v]) begin
        variant[v].unseen = keep;
        out.push_back(variant[v]);
      end
    end
  endfunction

  // Streams whose inputs change the counted sum
  function void counted_streams(ref bit relevant[]);
    relevant = new[STREAMS + parts];
    foreach (relevant[i]) relevant[i] = 0;
    relevant[7] = 1;
  endfunction

  // Streams an event of p depends on. With per-partition streams, another
  // partition's requests and aborts matter only to an admission or resume
  // that it blocks, which resolve_blockers tries separately, so the number
  // of variants no longer grows with the partitions that have inputs in
  // flight.
  protected function void event_streams(int unsigned p, ref bit relevant[]);
    relevant = new[STREAMS + parts];
    foreach (relevant[i]) relevant[i] = !strict_order || i < STREAMS || i == STREAMS + p;
  endfunction

  // Accept an admission or resume of p in world, or in the worlds where the
  // DUT has already seen inputs of the partition that blocks it
  protected function void resolve_blockers(bit resume, int unsigned p, blh_sched_world world,
                                           int unsigned depth, ref blh_sched_world accepted[$],
                                           ref string reason);
    string error;
    int unsigned stream;
    int unsigned count = 0;
    error = resume ? world.resume_error(p) : world.admit_error(p);
    if (error == "") begin
      accepted.push_back(world);
      return;
    end
    reason = error;

    // A blocking request refused on a budget of the last cycles has its end
    // still queued behind other ends, so also try the world in which that
    // refusal was decided. The world then owes the end within the window.
    if (world.blocker >= 0 && depth < parts) begin
      int unsigned q = world.blocker;
      if (world.pending[q] && !world.running[q] && world.refusal_open(q)) begin
        blh_sched_world refused = world.copy();
        refused.pending[q] = 0;
        refused.request_behind[q] = 0;
        refused.refusal_owed[q] = 1;
        resolve_blockers(resume, p, refused, depth + 1, accepted, reason);
      end
    end

    if (!strict_order || world.blocker < 0 || depth >= parts) return;
    stream = STREAMS + world.blocker;
    foreach (world.unseen[j]) if (world.unseen[j].stream == stream) count++;
    for (int unsigned prefix = 1; prefix <= count; prefix++) begin
      blh_sched_world variant[$];
      blh_sched_input keep[$];
      int unsigned rank = 0;
      variant.push_back(world.copy());
      foreach (world.unseen[j]) begin
        if (world.unseen[j].stream == stream && rank < prefix) begin
          blh_sched_world extra[$];
          foreach (variant[v]) variant[v].apply(world.unseen[j], extra);
          foreach (extra[e]) variant.push_back(extra[e]);
        end else begin
          keep.push_back(world.unseen[j]);
        end
        if (world.unseen[j].stream == stream) rank++;
      end
      foreach (variant[v]) begin
        variant[v].unseen = keep;
        resolve_blockers(resume, p, variant[v], depth + 1, accepted, reason);
      end
    end
  endfunction

  typedef enum int {
    OUT_ADMIT,
    OUT_HOLD,
    OUT_RESUME,
    OUT_START,
    OUT_BUDGET_ABORT,
    OUT_END
  } output_e;

  // Keep the worlds in which a DUT event is legal and apply it there
  protected function string check_output(output_e kind, int unsigned p, int unsigned result = 0,
                                         bit admitted = 0);
    blh_sched_world accepted[$];
    blh_sched_world all[$];
    blh_sched_world late[$];
    bit relevant[];
    string reason = "";
    event_streams(p, relevant);
    foreach (worlds[i]) expand_streams(worlds[i], relevant, all);
    foreach (all[i]) begin
      string error;
      case (kind)
        OUT_ADMIT, OUT_RESUME: begin
          resolve_blockers(kind == OUT_RESUME, p, all[i], 0, accepted, reason);
          continue;
        end
        OUT_HOLD: error = all[i].hold_error(p);
        OUT_START: error = all[i].start_error(p);
        OUT_BUDGET_ABORT: error = all[i].budget_abort_error(p, slack);
        default: error = all[i].end_error(p, result, admitted, slack);
      endcase
      if (error == "") accepted.push_back(all[i]);
      else reason = error;
    end

    // Report the reason of the world that has seen the most inputs, and go on
    // from every world after an illegal event, to keep checking
    if (accepted.size() > 0) reason = "";
    else accepted = worlds;
    foreach (accepted[i]) begin
      case (kind)
        OUT_ADMIT: accepted[i].admit(p);
        OUT_HOLD: accepted[i].hold(p);
        OUT_RESUME: accepted[i].resume(p);
        OUT_START: accepted[i].started[p] = 1;
        OUT_BUDGET_ABORT: accepted[i].budget_ending[p] = 1;
        default: begin
          // A late refusal may have ended the requests before a newer one
          // that now keeps p pending, so keep that outcome too. Above the
          // budget this holds only for a request that came while the
          // refusal may already have been decided.
          if (!admitted && result == 3 && accepted[i].pending[p] &&
              (accepted[i].cost[p] <= accepted[i].budget || accepted[i].request_behind[p])) begin
            blh_sched_world kept = accepted[i].copy();
            kept.refusable_age[p] = '1;
            kept.request_behind[p] = 0;
            late.push_back(kept);
          end
          accepted[i].finish(p, result, admitted);
        end
      endcase
    end
    foreach (late[i]) accepted.push_back(late[i]);
    worlds = merge(accepted);
    if (reason == "") return "";
    return $sformatf("cycle %0d partition %0d %s: %s", cycle, p, kind.name(), reason);
  endfunction

  // DUT events, each '' when legal
  function string on_admit(int unsigned p);
    return check_output(OUT_ADMIT, p);
  endfunction

  function string on_hold(int unsigned p);
    return check_output(OUT_HOLD, p);
  endfunction

  function string on_resume(int unsigned p);
    return check_output(OUT_RESUME, p);
  endfunction

  // Start of the run after a good snapshot
  function string on_start(int unsigned p);
    return check_output(OUT_START, p);
  endfunction

  // Budget abort sent to a held run
  function string on_budget_abort(int unsigned p);
    return check_output(OUT_BUDGET_ABORT, p);
  endfunction

  // Run end with its result code; admitted is 0 for a request cancelled or
  // refused before admission
  function string on_end(int unsigned p, int unsigned result, bit admitted);
    return check_output(OUT_END, p, result, admitted);
  endfunction

  // Check the COUNTED register: counted within enforced, and equal to the
  // model's counted sum in some state of the last K + 2 cycles
  function string check_counted(longint unsigned counted, longint unsigned enforced);
    bit match = 0;
    if (counted > enforced) return $sformatf("counted %0d above enforced %0d", counted, enforced);
    foreach (worlds[i]) if (worlds[i].counted() == counted) match = 1;
    foreach (counted_history[i]) if (counted_history[i] == counted) match = 1;
    if (!match) return $sformatf("counted %0d matches no model state", counted);
    return "";
  endfunction

  // Model invariants: the counted sum never exceeds the enforced budget
  function string check_invariants();
    foreach (worlds[i]) begin
      if (worlds[i].counted() > worlds[i].enforced) begin
        return $sformatf(
            "cycle %0d counted %0d above enforced %0d",
            cycle,
            worlds[i].counted(),
            worlds[i].enforced
        );
      end
    end
    if (overflows > 0) return $sformatf("%0d model states dropped", overflows);
    return "";
  endfunction

  // Return a reason if, in every state, an obligation of the DUT is overdue
  // by more than slack cycles: an admission that is due, a pending partition
  // above the budget not yet refused, a hold the budget needs, or a held run
  // past its hold limit. Call once per cycle after tick.
  function string check_progress();
    string reason = "";
    if (refusal_missing) return $sformatf("cycle %0d BUDGET refusal taken as decided never ended", cycle);
    foreach (worlds[i]) begin
      string world_reason = "";
      if (worlds[i].admit_due_age > slack) world_reason = "admission overdue";
      if (worlds[i].refuse_due_age > slack) world_reason = "BUDGET refusal overdue";
      if (worlds[i].hold_due_age > slack) world_reason = "hold overdue";
      for (int unsigned p = 0; p < worlds[i].parts; p++) begin
        if (worlds[i].held[p] && worlds[i].hold_age[p] > worlds[i].hold_limit + slack) begin
          world_reason = $sformatf("partition %0d held past its hold limit", p);
        end
      end
      if (world_reason == "") return "";
      reason = world_reason;
    end
    return $sformatf("cycle %0d %s", cycle, reason);
  endfunction

  // Number of states the model keeps
  function int unsigned world_count();
    return worlds.size();
  endfunction

  // Whether p is pending, running or held in some state
  function bit maybe_pending(int unsigned p);
    foreach (worlds[i]) if (worlds[i].pending[p]) return 1;
    return 0;
  endfunction

  function bit maybe_running(int unsigned p);
    foreach (worlds[i]) if (worlds[i].running[p]) return 1;
    return 0;
  endfunction

  function bit maybe_held(int unsigned p);
    foreach (worlds[i]) if (worlds[i].held[p]) return 1;
    return 0;
  endfunction
endclass
