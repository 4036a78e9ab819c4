// Command timelines and port waits, filled by the bound performance monitor

// Cycle of each boundary a command passed, 0 where it never passed one
typedef struct {
  int unsigned ring;
  longint unsigned seq;
  bit [7:0] opcode;
  int unsigned tree;
  key_t key;
  int unsigned ctx;
  int unsigned busy;
  longint unsigned offered;
  longint unsigned decoded;
  longint unsigned started;
  longint unsigned looked_up;
  longint unsigned update_started;
  longint unsigned shared_wait;
  longint unsigned exclusive_wait;
  longint unsigned pass_on;
  longint unsigned pass_off;
  longint unsigned finished;
  longint unsigned retired;
  longint unsigned cpl_handed;
  longint unsigned cpl_issued;
  int unsigned node_requests;
  int unsigned node_hits;
  longint unsigned parked;
  int unsigned pass_restarts;
} fx_perf_rec;

class fx_perf_log;
  // Finished timelines, in completion issue order
  static fx_perf_rec done[$];

  // Contexts in use per cycle from trace_start on, while tracing
  static bit tracing;
  static longint unsigned trace_start;
  static byte unsigned busy_trace[$];

  // Node request ports: 0 search, 1 update, 2 scan
  static int unsigned wait_bound = 48;
  static longint unsigned port_requests[3];
  static longint unsigned port_worst[3];
  static longint unsigned port_over[3];
  static longint unsigned port_worst_at[3];

  // The monitor follows commands only while active, and starts from an idle engine
  static bit present;
  static bit active;
  static int unsigned monitor_errors;
  static longint unsigned ring_seq[8];

  static function void clear();
    done.delete();
    foreach (ring_seq[r]) ring_seq[r] = 0;
    busy_trace.delete();
    tracing = 0;
    for (int p = 0; p < 3; p++) begin
      port_requests[p] = 0;
      port_worst[p] = 0;
      port_over[p] = 0;
      port_worst_at[p] = 0;
    end
  endfunction

  static function void start_trace(longint unsigned now);
    busy_trace.delete();
    trace_start = now;
    tracing = 1;
  endfunction

  static function void error(string msg);
    monitor_errors++;
    fx_report::error({"performance monitor: ", msg});
  endfunction

  // Phase lengths of one timeline, in the order of the breakdown table
  static function string phases(fx_perf_rec r, longint unsigned arrival);
    longint unsigned engine_end = r.finished;
    string text;
    text = $sformatf("%6d %6d %6d", r.offered - arrival, r.decoded - r.offered, r.started - r.decoded);
    if (r.update_started != 0) begin
      text = {text, $sformatf(" %6d %6d %6d %6d", r.looked_up - r.started, r.update_started - r.looked_up,
                              r.shared_wait, r.exclusive_wait)};
      if (r.pass_off != 0)
        text = {text, $sformatf(" %6d %6d", r.pass_off - r.update_started - r.shared_wait - r.exclusive_wait,
                                r.finished - r.pass_off)};
      else
        text = {text, $sformatf(" %6d %6s", r.finished - r.update_started - r.shared_wait - r.exclusive_wait,
                                "-")};
    end else begin
      text = {text, $sformatf(" %6d %6s %6s %6s %6s %6s", r.finished - r.started, "-", "-", "-", "-", "-")};
    end
    text = {text, $sformatf(" %6d %6d", r.retired - engine_end, r.cpl_issued - r.retired)};
    return text;
  endfunction

  static function string phase_header();
    return $sformatf("%6s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s", "pool", "ctx", "hazard", "pass1", "slot",
                     "shared", "excl", "pass2", "report", "retire", "cpl");
  endfunction
endclass
