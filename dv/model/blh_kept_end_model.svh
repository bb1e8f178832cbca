// Kept run end and aborts

// Ends of one partition whose run end a warm reset kept in its release wait,
// with the requests and aborts that meet it. Every input and port event is
// numbered by the edge of the warm reset that ends its cycle, edge 1 being
// the first that samples rst_n low. Give every input first, then each
// sm_done, fault report and STATUS read in the order they came, and call
// finish once nothing more is due. Each check returns '' when the event is
// legal and a reason otherwise.
class blh_kept_end_model;
  // What became of the request
  typedef enum int {
    REQUEST_NONE,
    REQUEST_DROPPED,
    REQUEST_PENDING,
    REQUEST_CANCELLED,
    REQUEST_OPEN,
    REQUEST_ADMITTED
  } request_e;

  // Edge after H' at which the first input is taken
  localparam int TAKEN_AFTER_HIGH = 3;
  // Cycles from an input to the scheduler acting on it
  localparam int ACT_LATENCY = 2;

  int edge_high;
  int end_length;
  // Reach stages S each way between the fabric and the slice
  int stages;
  int unsigned kept_result;
  int unsigned kept_interval;
  // The kept end's report is not taken while the window is checked, which
  // keeps a pending request from being admitted
  bit report_held;
  // Result of a request that is admitted after the kept end
  int unsigned request_result;

  int request_edge;
  int abort_edges[$];
  request_e request_state;
  int request_abort_edge;

  protected bit inputs_closed;
  protected bit kept_seen;
  protected bit request_seen;
  protected bit kept_report_due;
  protected bit request_report_due;
  protected bit request_report_allowed;
  protected int unsigned request_report_code;
  protected bit guarded_cleared;
  protected int guarded_cleared_edge;

  function new(int edge_high, int end_length, int stages, int unsigned kept_result,
               int unsigned kept_interval, bit report_held, int unsigned request_result);
    this.edge_high = edge_high;
    this.end_length = end_length;
    this.stages = stages;
    this.kept_result = kept_result;
    this.kept_interval = kept_interval;
    this.report_held = report_held;
    this.request_result = request_result;
    request_edge = 0;
    request_state = REQUEST_NONE;
    request_abort_edge = 0;
    guarded_cleared_edge = 0;
  endfunction

  // Edges after H' at which the kept end leaves the sequencer: the guard
  // thaws after edge H' + 8, or H' + 4 + S beyond four stages, and the end
  // leaves in the cycle after the first unfrozen one
  static function int leave_after_high(int stages);
    return ((stages <= 4) ? 8 : 4 + stages) + 2;
  endfunction

  // Edges of the reset sequence. The internal warm reset asserts after edge
  // 5 + S.
  function int reset_edge();
    return 5 + stages;
  endfunction

  function int first_taken_edge();
    return edge_high + TAKEN_AFTER_HIGH;
  endfunction

  function int kept_edge();
    return leave_edge() + end_length;
  endfunction

  function int leave_edge();
    return edge_high + leave_after_high(stages);
  endfunction

  // An input high only at edges 1 to H' + 2 is lost
  function bit taken(int at);
    return at >= first_taken_edge();
  endfunction

  // sm_test_req of the partition high in the cycle that ends at edge at
  function void request(int at);
    request_edge = at;
  endfunction

  // sm_abort high, or a CMD_ABORT write completing, in the cycle that ends
  // at edge at
  function void abort(int at);
    abort_edges.push_back(at);
  endfunction

  // Apply the inputs in edge order. An abort never touches the kept end.
  // It cancels a pending request, drops one taken in its own cycle, and
  // otherwise has no effect. A request still pending is admitted once the
  // kept end has been sent, unless the kept end's report waits.
  protected function request_e settle_request(output int cancel_edge);
    int edges[$] = abort_edges;
    request_e state = REQUEST_NONE;
    cancel_edge = 0;
    edges.sort();
    if (request_edge != 0 && taken(request_edge)) state = REQUEST_PENDING;
    foreach (edges[i]) begin
      if (!taken(edges[i]) || state != REQUEST_PENDING || edges[i] < request_edge) continue;
      cancel_edge = edges[i];
      if (edges[i] == request_edge) state = REQUEST_DROPPED;
      else if (report_held || edges[i] + ACT_LATENCY <= leave_edge()) state = REQUEST_CANCELLED;
      else state = REQUEST_OPEN;
    end
    return state;
  endfunction

  protected function void close_inputs();
    if (inputs_closed) return;
    inputs_closed = 1;
    request_state = settle_request(request_abort_edge);
    if (request_state == REQUEST_PENDING && !report_held) request_state = REQUEST_ADMITTED;
    kept_report_due = (kept_result != MODEL_PASS);
  endfunction

  // Whether the inputs given so far leave the request pending behind the
  // held report
  function bit request_pending();
    int unused;
    return settle_request(unused) == REQUEST_PENDING && report_held;
  endfunction

  // Number of sm_done pulses due
  function int unsigned ends_due();
    close_inputs();
    return 1 + ((request_state inside {REQUEST_CANCELLED, REQUEST_OPEN, REQUEST_ADMITTED}) ? 1 : 0);
  endfunction

  function string describe();
    string text;
    close_inputs();
    text = $sformatf("kept end with result %0d at edge %0d", kept_result, kept_edge());
    if (kept_report_due) text = {text, " and its report"};
    case (request_state)
      REQUEST_DROPPED: text = {text, ", request dropped by the abort in its cycle"};
      REQUEST_PENDING: text = {text, ", request still pending"};
      REQUEST_CANCELLED: text = {text, ", request cancelled with ABORTED and no report"};
      REQUEST_OPEN: text = {text, ", request cancelled or aborted after its admission"};
      REQUEST_ADMITTED: begin
        text = {
          text, $sformatf(", request admitted after the kept end, result %0d", request_result)
        };
      end
      default: ;
    endcase
    return text;
  endfunction

  // One sm_done pulse of the partition
  function string on_done(int at, int unsigned result);
    close_inputs();
    if (at == kept_edge() && !kept_seen) begin
      kept_seen = 1;
      if (result != kept_result) begin
        return $sformatf("kept end at edge %0d with result %0d, the run's own is %0d", at, result,
                         kept_result);
      end
      return "";
    end
    if (request_seen || !(request_state inside {REQUEST_CANCELLED, REQUEST_OPEN, REQUEST_ADMITTED}))
    begin
      return $sformatf("sm_done at edge %0d with result %0d, no end left to come", at, result);
    end
    request_seen = 1;
    case (request_state)
      REQUEST_CANCELLED: begin
        if (result != MODEL_ABORTED)
          return $sformatf("cancelled request ended with result %0d", result);
        if (at <= request_abort_edge) return $sformatf("cancel at edge %0d before its abort", at);
      end
      REQUEST_OPEN: begin
        if (result == MODEL_ABORTED) begin
          request_report_allowed = 1;
          request_report_code = MODEL_ABORTED;
        end else if (result == request_result && at > kept_edge()) begin
          request_report_due  = 1;
          request_report_code = result;
        end else begin
          return $sformatf("request met by a late abort ended with result %0d at edge %0d", result,
                           at);
        end
      end
      default: begin
        if (result != request_result) begin
          return $sformatf("admitted request ended with result %0d, expected %0d", result,
                           request_result);
        end
        if (at <= kept_edge())
          return $sformatf("admitted request ended at edge %0d, before the kept end", at);
        request_report_due  = 1;
        request_report_code = result;
      end
    endcase
    return "";
  endfunction

  // One fault report of the partition
  function string on_report(int unsigned code, int unsigned interval);
    close_inputs();
    if (kept_report_due && kept_seen && code == kept_result) begin
      kept_report_due = 0;
      if (interval != kept_interval) begin
        return $sformatf("kept end's report names interval %0d, expected %0d", interval,
                         kept_interval);
      end
      return "";
    end
    if ((request_report_due || request_report_allowed) && code == request_report_code) begin
      request_report_due = 0;
      request_report_allowed = 0;
      return "";
    end
    return $sformatf("fault report with code %0d that no end owes", code);
  endfunction

  // STATUS bit 4 in a read whose PREADY is in the cycle that ends at edge
  // at. It is set from the internal reset until the kept end has been sent,
  // and once clear it stays clear.
  function string on_status(int at, bit guarded);
    if (at <= reset_edge()) return "";
    if (!guarded && at <= leave_edge() + 1) begin
      return $sformatf("STATUS bit 4 clear at edge %0d, before the kept end was sent", at);
    end
    if (!guarded && !guarded_cleared) begin
      guarded_cleared = 1;
      guarded_cleared_edge = at;
    end
    if (guarded && guarded_cleared) begin
      return $sformatf("STATUS bit 4 set again at edge %0d, clear at edge %0d", at,
                       guarded_cleared_edge);
    end
    return "";
  endfunction

  // STATUS bit 4 once the ends have come
  function string on_status_settled(bit guarded);
    if (guarded) return "STATUS bit 4 still set after the kept end";
    return "";
  endfunction

  // Edge of the first read that showed bit 4 clear, 0 if none
  function int guarded_clear_edge();
    return guarded_cleared_edge;
  endfunction

  // What never came
  function string finish();
    string reason = "";
    close_inputs();
    if (!kept_seen) reason = $sformatf("no kept end at edge %0d", kept_edge());
    else if (request_state inside {REQUEST_CANCELLED, REQUEST_OPEN, REQUEST_ADMITTED} && !request_seen)
      reason = "no end for the request";
    else if (kept_report_due)
      reason = $sformatf("no report for the kept end's result %0d", kept_result);
    else if (request_report_due)
      reason = $sformatf("no report for the request's result %0d", request_report_code);
    return reason;
  endfunction
endclass
