// Reference model and stimulus of the dispatcher testbench
package tb_fx_dispatch_pkg;
  import fx_pkg::*;

  // Hazard class on one tree, written from the ordering rules
  typedef enum int {
    RefNone,
    RefPointRead,
    RefPointWrite,
    RefTreeRead,
    RefTreeWrite
  } ref_class_e;

  class ref_op;
    fx_op_t op;
    int unsigned seq;
    bit started;
    bit pass_one_seen;
    fx_result_t pass_one;
    bit upd_started;
    bit result_seen;
    fx_result_t result;
    bit compared;
    bit scarce;
    // Pool gate: entered at the compare, left at the let-go
    bit gated;
    bit let_go;
    bit marked;
    bit mark_held;
    bit alone;
    int unsigned ctx;
    int unsigned missed_let_go;

    function new(fx_op_t op, int unsigned seq);
      this.op  = op;
      this.seq = seq;
    endfunction

    function bit is_set_op();
      return op.opcode inside {OpUnion, OpIntersect, OpDifference};
    endfunction

    function bit is_point_writer();
      return op.opcode inside {OpInsert, OpDelete};
    endfunction

    // INSERTs and set operations take nodes from the pool, DELETEs give them back
    function bit is_consumer();
      return !op.invalid && (op.opcode == OpInsert || is_set_op());
    endfunction

    function bit is_pool_user();
      return is_consumer() || (!op.invalid && op.opcode == OpDelete);
    endfunction

    // Two pool users wait for each other when either is a scarce consumer,
    // which is a set operation or a consumer taken while one is in flight
    function bit pool_conflicts(ref_op other);
      return is_pool_user() && other.is_pool_user() && (scarce || other.scarce);
    endfunction

    function bit scan_route();
      return op.opcode inside {OpScan, OpUnion, OpIntersect, OpDifference};
    endfunction

    // Pass one of an INSERT or DELETE hands over to the update engine
    function bit needs_update();
      return is_point_writer() && pass_one_seen && (pass_one.status == StatusOk ||
          (pass_one.status == StatusNotFound && op.opcode == OpInsert));
    endfunction

    // Trees named by the op with their classes
    function void uses(output ref_class_e classes[3], output int trees[3]);
      classes = '{RefNone, RefNone, RefNone};
      trees   = '{int'(op.tree_a), int'(op.tree_b), int'(op.tree_out)};
      if (op.invalid) return;
      case (op.opcode)
        OpSearch: classes[0] = RefPointRead;
        OpInsert, OpDelete: classes[0] = RefPointWrite;
        OpPred, OpSucc, OpMin, OpMax, OpCount, OpScan: classes[0] = RefTreeRead;
        OpUnion, OpIntersect, OpDifference: begin
          classes[0] = RefTreeRead;
          classes[1] = RefTreeRead;
          classes[2] = RefTreeWrite;
        end
        default: ;
      endcase
    endfunction

    static function bit writes(ref_class_e c);
      return c == RefPointWrite || c == RefTreeWrite;
    endfunction

    static function bit is_point(ref_class_e c);
      return c == RefPointRead || c == RefPointWrite;
    endfunction

    function bit conflicts(ref_op other);
      ref_class_e mine[3];
      ref_class_e theirs[3];
      int my_trees[3];
      int their_trees[3];
      uses(mine, my_trees);
      other.uses(theirs, their_trees);
      foreach (mine[i]) begin
        foreach (theirs[j]) begin
          if (mine[i] == RefNone || theirs[j] == RefNone) continue;
          if (my_trees[i] != their_trees[j]) continue;
          if (mine[i] == RefTreeWrite || theirs[j] == RefTreeWrite) return 1;
          if (is_point(mine[i]) && is_point(theirs[j])) begin
            if (op.key == other.op.key && (writes(mine[i]) || writes(theirs[j]))) return 1;
          end else if (writes(mine[i]) || writes(theirs[j])) begin
            return 1;
          end
        end
      end
      return 0;
    endfunction
  endclass

  // Random ops over few trees and keys so that conflicts are frequent
  class op_source;
    int unsigned num_trees = 3;
    int unsigned num_keys = 4;
    int unsigned invalid_percent = 10;
    int unsigned tree_op_percent = 25;
    int unsigned set_op_percent = 8;
    int unsigned next_seq = 1;

    function fx_op_t make(int unsigned ring, logic [7:0] opcode = 8'h00,
                          logic [KeyWidth-1:0] key = '1);
      fx_op_t op;
      int unsigned pick;
      op = '0;
      op.ring = RingIdWidth'(ring);
      if (opcode == 8'h00) begin
        pick = $urandom_range(99);
        if (pick < set_op_percent) begin
          opcode = 8'(OpUnion + $urandom_range(2));
        end else if (pick < set_op_percent + tree_op_percent) begin
          opcode = 8'(OpPred + $urandom_range(5));
        end else if (pick < 60) begin
          opcode = 8'(OpSearch);
        end else begin
          opcode = 8'(OpInsert + $urandom_range(1));
        end
      end
      op.opcode = opcode;
      op.tree_a = TreeIdWidth'($urandom_range(num_trees - 1));
      op.tree_b = TreeIdWidth'($urandom_range(num_trees - 1));
      op.tree_out = TreeIdWidth'($urandom_range(num_trees - 1));
      op.key = (key == '1) ? KeyWidth'($urandom_range(num_keys - 1)) : key;
      op.upper_key = {$urandom, $urandom};
      op.value = {$urandom, $urandom};
      op.invalid = ($urandom_range(99) < invalid_percent);
      if (opcode inside {OpUnion, OpIntersect, OpDifference} &&
          (op.tree_out == op.tree_a || op.tree_out == op.tree_b)) begin
        op.invalid = 1'b1;
      end
      op.result_write = 1'($urandom);
      op.result_index = ResultIdxWidth'($urandom);
      // The sequence number rides in fields the dispatcher passes through
      op.max_count = next_seq;
      op.out_addr = AxiAddrWidth'(next_seq);
      op.tag = TagWidth'(next_seq);
      next_seq++;
      return op;
    endfunction
  endclass

  // Scoreboard from the ordering rules and the routing of each opcode
  class dispatch_scoreboard;
    ref_op by_seq[int unsigned];
    int unsigned ring_order[NumRings][$];
    int unsigned ctx_seq[NumContexts];
    logic [CsnWidth-1:0] csn[NumTrees];
    int unsigned accepted;
    int unsigned started;
    int unsigned search_starts;
    int unsigned scan_starts;
    int unsigned upd_starts;
    int unsigned upd_found;
    int unsigned pass_one_finished;
    int unsigned changed_retired;
    int unsigned retired;
    int unsigned errors;
    int unsigned compare_seq;
    bit compare_due;
    int unsigned scarce_compares;
    int unsigned gated_compares;
    int unsigned consumer_overlaps;

    // Pool gate. A let-go decided in one cycle shows in the dispatcher's gate
    // flags in the next, so each edge first checks the let-go of the cycle
    // before against the state kept at the edge before, and then keeps the
    // state of the cycle that ends.
    int unsigned seq_of_ctx[NumContexts];
    bit gate_before[NumContexts];
    int unsigned marks;
    bit decision_known;
    bit decision_any;
    int unsigned decision_seq;
    bit decision_eligible;
    bit decision_fits;
    bit decision_older_pool;
    bit decision_older_scarce;
    bit decision_alone_held;
    int unsigned decision_free;
    int unsigned decision_marks;
    int unsigned let_go_marked;
    int unsigned let_go_alone;
    int unsigned let_go_delete;
    int unsigned gate_waits;
    int unsigned fits_at_edge;
    int unsigned short_at_edge;
    int unsigned upd_overlaps;
    int unsigned missed_limit = 0;

    function new();
      foreach (csn[t]) csn[t] = '0;
    endfunction

    function void fail(string text);
      errors++;
      $error("scoreboard: %s", text);
    endfunction

    function int unsigned in_flight();
      return by_seq.num();
    endfunction

    function void on_accept(fx_op_t op, int unsigned ctx);
      ref_op entry;
      entry = new(op, op.max_count);
      entry.ctx = ctx;
      seq_of_ctx[ctx] = entry.seq;
      by_seq[entry.seq] = entry;
      ring_order[op.ring].push_back(entry.seq);
      accepted++;
      compare_seq = entry.seq;
      compare_due = 1;
    endfunction

    // The hazard compare runs in the cycle after the accept, with the set
    // operations not retired before it. Called at the edge that ends that
    // cycle, ahead of its retirement. Every INSERT and DELETE that is not
    // scarce enters the pool gate there.
    function void on_compare();
      ref_op entry;
      bit set_before;
      if (!compare_due) return;
      compare_due = 0;
      entry = by_seq[compare_seq];
      set_before = 0;
      foreach (by_seq[other]) begin
        if (other < compare_seq && by_seq[other].is_set_op() && !by_seq[other].op.invalid) begin
          set_before = 1;
        end
      end
      entry.scarce = entry.is_consumer() && (entry.is_set_op() || set_before);
      entry.gated = entry.is_pool_user() && !entry.scarce;
      entry.compared = 1;
      if (entry.scarce) scarce_compares++;
      if (entry.gated) gated_compares++;
    endfunction

    function bit unretired(int unsigned seq);
      return by_seq.exists(seq);
    endfunction

    // Let-go of the cycle before, seen as a gate flag that fell without a
    // retirement, against the decision kept for that cycle
    function void check_let_go(bit gate_now[NumContexts]);
      int unsigned seen[$];
      foreach (gate_now[c]) begin
        if (gate_before[c] && !gate_now[c] && unretired(seq_of_ctx[c])) begin
          seen.push_back(seq_of_ctx[c]);
        end
      end
      if (seen.size() > 1) fail($sformatf("%0d contexts let go in one cycle", seen.size()));
      foreach (seen[i]) begin
        ref_op entry = by_seq[seen[i]];
        if (!entry.gated || entry.let_go) begin
          fail($sformatf("op %0d let go without being gated", entry.seq));
          continue;
        end
        if (!decision_known || !decision_any || decision_seq != entry.seq) begin
          fail($sformatf("op %0d let go ahead of older gated op %0d", entry.seq, decision_seq));
        end else if (!decision_eligible) begin
          fail($sformatf(
               "op %0d let go with %0d free and %0d earmarks, older scarce %0b, alone held %0b, older pool user %0b",
               entry.seq, decision_free, decision_marks, decision_older_scarce,
               decision_alone_held, decision_older_pool));
        end
        entry.let_go = 1;
        if (entry.op.opcode == OpDelete) begin
          let_go_delete++;
        end else if (decision_fits) begin
          if (decision_free == EarmarkNodes * (decision_marks + 1)) fits_at_edge++;
          entry.marked = 1;
          entry.mark_held = 1;
          marks++;
          let_go_marked++;
        end else begin
          entry.alone = 1;
          let_go_alone++;
        end
      end
      // A let-go that the rule allows is not held back
      if (decision_known && decision_any && decision_eligible && seen.size() == 0 &&
          unretired(decision_seq)) begin
        ref_op entry = by_seq[decision_seq];
        entry.missed_let_go++;
        if (entry.missed_let_go > missed_limit) begin
          fail($sformatf("op %0d not let go for %0d cycles with %0d free and %0d earmarks",
                         entry.seq, entry.missed_let_go, decision_free, decision_marks));
        end
      end else if (decision_known && decision_any && !decision_eligible && seen.size() == 0) begin
        gate_waits++;
        if (decision_free + 1 == EarmarkNodes * (decision_marks + 1)) short_at_edge++;
      end
    endfunction

    // Gate flags of the dispatcher against the reference, after the let-go
    function void check_gate_flags(bit gate_now[NumContexts], bit mark_now[NumContexts],
                                   bit alone_now[NumContexts]);
      foreach (gate_now[c]) begin
        bit want_gate;
        bit want_mark;
        bit want_alone;
        want_gate  = 0;
        want_mark  = 0;
        want_alone = 0;
        if (unretired(seq_of_ctx[c])) begin
          ref_op entry = by_seq[seq_of_ctx[c]];
          want_gate  = entry.gated && !entry.let_go;
          want_mark  = entry.mark_held;
          want_alone = entry.alone;
        end
        if (gate_now[c] != want_gate || mark_now[c] != want_mark || alone_now[c] != want_alone) begin
          fail($sformatf("context %0d gate %0b earmark %0b alone %0b, expected %0b %0b %0b", c,
                         gate_now[c], mark_now[c], alone_now[c], want_gate, want_mark, want_alone));
        end
        gate_before[c] = gate_now[c];
      end
    endfunction

    // The rule for the oldest gated op in the cycle that ends, from the state
    // as it stands before that cycle's results, compares and retirements
    function void keep_decision(int unsigned free);
      ref_op oldest;
      oldest = null;
      foreach (by_seq[seq]) begin
        if (by_seq[seq].gated && !by_seq[seq].let_go) begin
          oldest = by_seq[seq];
          break;
        end
      end
      decision_known = 1;
      decision_any = (oldest != null);
      decision_free = free;
      decision_marks = marks;
      if (oldest == null) return;
      decision_seq = oldest.seq;
      decision_older_pool = 0;
      decision_older_scarce = 0;
      decision_alone_held = 0;
      foreach (by_seq[seq]) begin
        if (by_seq[seq].alone) decision_alone_held = 1;
        if (seq < oldest.seq && by_seq[seq].is_pool_user()) decision_older_pool = 1;
        if (seq < oldest.seq && by_seq[seq].scarce) decision_older_scarce = 1;
      end
      decision_fits = free >= EarmarkNodes * (marks + 1);
      decision_eligible = !decision_older_scarce && !decision_alone_held &&
          (oldest.op.opcode == OpDelete || decision_fits || !decision_older_pool);
    endfunction

    function void drop_mark(ref_op entry);
      if (entry.mark_held) begin
        entry.mark_held = 0;
        marks--;
      end
    endfunction

    function ref_op lookup(int unsigned seq, string what);
      if (!by_seq.exists(seq)) begin
        fail($sformatf("%s of unknown op %0d", what, seq));
        return null;
      end
      return by_seq[seq];
    endfunction

    function bit payload_differs(ref_op entry, fx_start_t start);
      return start.key != entry.op.key || start.opcode != entry.op.opcode ||
          start.tree_a != entry.op.tree_a || start.tree_b != entry.op.tree_b ||
          start.tree_out != entry.op.tree_out || start.value != entry.op.value ||
          start.upper_key != entry.op.upper_key || start.out_addr != entry.op.out_addr;
    endfunction

    // First start of an op, on the search or the scan port
    function void on_start(fx_start_t start, bit scan_port);
      ref_op entry;
      int unsigned seq;
      seq   = start.max_count;
      entry = lookup(seq, "start");
      if (entry == null) return;
      if (entry.op.invalid) fail($sformatf("invalid op %0d started", seq));
      if (entry.started) fail($sformatf("op %0d started twice", seq));
      if (entry.scan_route() != scan_port) begin
        fail($sformatf(
             "op %0d opcode %0h started on the %s port",
             seq,
             entry.op.opcode,
             scan_port ? "scan" : "search"
             ));
      end
      if (payload_differs(entry, start)) fail($sformatf("start payload of op %0d differs", seq));
      if (!entry.compared) fail($sformatf("op %0d started before its compare", seq));
      foreach (by_seq[other]) begin
        if (other < seq && by_seq[other].conflicts(entry)) begin
          fail($sformatf("op %0d started before conflicting op %0d retired", seq, other));
        end
        if (other < seq && by_seq[other].pool_conflicts(entry)) begin
          fail($sformatf("pool user %0d started before op %0d retired, scarce %0b and %0b", seq,
                         other, entry.scarce, by_seq[other].scarce));
        end
        if (other < seq && entry.is_consumer() && by_seq[other].is_consumer()) begin
          consumer_overlaps++;
        end
      end
      entry.started = 1;
      ctx_seq[start.ctx] = seq;
      started++;
      if (scan_port) scan_starts++;
      else search_starts++;
    endfunction

    function void on_search_result(fx_result_t result);
      ref_op entry;
      entry = lookup(ctx_seq[result.ctx], "search result");
      if (entry == null) return;
      if (!entry.started || entry.scan_route() || entry.pass_one_seen || entry.result_seen) begin
        fail($sformatf("unexpected search result of op %0d", entry.seq));
        return;
      end
      if (entry.is_point_writer()) begin
        entry.pass_one = result;
        entry.pass_one_seen = 1;
        if (entry.needs_update()) return;
        pass_one_finished++;
      end
      entry.result = result;
      entry.result_seen = 1;
    endfunction

    // Second pass of an INSERT or DELETE, with the lookup's outcome
    function void on_upd_start(fx_upd_start_t start);
      ref_op entry;
      entry = lookup(ctx_seq[start.op.ctx], "update start");
      if (entry == null) return;
      if (start.op.max_count != entry.seq) begin
        fail($sformatf(
             "update start on context %0d carries op %0d, expected %0d",
             start.op.ctx,
             start.op.max_count,
             entry.seq
             ));
        return;
      end
      if (!entry.needs_update() || entry.upd_started || entry.result_seen) begin
        fail($sformatf("op %0d opcode %0h started on the update port", entry.seq, entry.op.opcode));
        return;
      end
      if (entry.gated && !entry.let_go) begin
        fail($sformatf("op %0d started its second pass while gated", entry.seq));
      end
      foreach (by_seq[other]) begin
        ref_op running = by_seq[other];
        if (other == entry.seq || !running.upd_started || running.result_seen) continue;
        if (running.alone || entry.alone) begin
          fail($sformatf("second pass of op %0d overlaps op %0d, one of them alone", entry.seq,
                         other));
        end
        if (running.op.opcode == OpInsert && entry.op.opcode == OpInsert) upd_overlaps++;
      end
      if (payload_differs(entry, start.op)) begin
        fail($sformatf("update start payload of op %0d differs", entry.seq));
      end
      if (start.found != (entry.pass_one.status == StatusOk) ||
          start.old_value != entry.pass_one.value) begin
        fail($sformatf(
             "op %0d update start found %0b old %h, lookup gave %s %h",
             entry.seq,
             start.found,
             start.old_value,
             entry.pass_one.status.name(),
             entry.pass_one.value
             ));
      end
      entry.upd_started = 1;
      upd_starts++;
      if (start.found) upd_found++;
    endfunction

    function void on_final_result(fx_result_t result, bit scan_port);
      ref_op entry;
      entry = lookup(ctx_seq[result.ctx], scan_port ? "scan result" : "update result");
      if (entry == null) return;
      if (entry.result_seen || (scan_port ? !(entry.started && entry.scan_route()) :
                                            !entry.upd_started)) begin
        fail($sformatf("unexpected %s result of op %0d", scan_port ? "scan" : "update", entry.seq));
        return;
      end
      entry.result = result;
      entry.result_seen = 1;
      if (!scan_port) drop_mark(entry);
    endfunction

    function void on_retire(fx_retire_t record);
      ref_op entry;
      int unsigned seq;
      logic [CsnWidth-1:0] want_a;
      logic [CsnWidth-1:0] want_b;
      logic [CsnWidth-1:0] want_out;
      if (ring_order[record.ring].size() == 0) begin
        fail($sformatf("retirement on ring %0d with nothing in flight", record.ring));
        return;
      end
      seq   = ring_order[record.ring].pop_front();
      entry = by_seq[seq];
      drop_mark(entry);
      by_seq.delete(seq);
      retired++;
      if (record.tag != TagWidth'(seq)) begin
        fail($sformatf("ring %0d retired tag %0h, expected op %0d", record.ring, record.tag, seq));
        return;
      end
      if (record.opcode != entry.op.opcode || record.result_write != entry.op.result_write ||
          record.result_index != entry.op.result_index) begin
        fail($sformatf("record fields of op %0d differ", seq));
      end
      if (entry.op.invalid) begin
        if (record.status != StatusInvalid || record.key != '0 || record.value != '0 ||
            record.replaced || record.csn_a != '0 || record.csn_b != '0 || record.csn_out != '0) begin
          fail($sformatf("invalid op %0d record wrong", seq));
        end
        return;
      end
      if (!entry.result_seen) begin
        fail($sformatf("op %0d retired before its result", seq));
        return;
      end
      if (entry.is_point_writer() && (entry.needs_update() != entry.upd_started)) begin
        fail($sformatf(
             "op %0d retired with update start %0b after lookup %s",
             seq,
             entry.upd_started,
             entry.pass_one.status.name()
             ));
      end
      if (record.status != entry.result.status || record.replaced != entry.result.replaced ||
          record.key != entry.result.key || record.value != entry.result.value) begin
        fail($sformatf("result fields of op %0d differ", seq));
      end
      if (entry.result.changed && entry.is_point_writer()) csn[entry.op.tree_a]++;
      if (entry.result.changed && entry.is_set_op()) csn[entry.op.tree_out]++;
      if (entry.result.changed && (entry.is_point_writer() || entry.is_set_op())) begin
        changed_retired++;
      end
      want_a   = csn[entry.op.tree_a];
      want_b   = entry.is_set_op() ? csn[entry.op.tree_b] : '0;
      want_out = entry.is_set_op() ? csn[entry.op.tree_out] : '0;
      if (record.csn_a != want_a || record.csn_b != want_b || record.csn_out != want_out) begin
        fail($sformatf(
             "op %0d CSNs %0d %0d %0d, expected %0d %0d %0d",
             seq,
             record.csn_a,
             record.csn_b,
             record.csn_out,
             want_a,
             want_b,
             want_out
             ));
      end
    endfunction
  endclass

  // Jobs of one engine model, answered after their due cycle in random order
  class engine_model;
    typedef struct {
      fx_result_t result;
      longint unsigned due;
    } job_t;
    job_t jobs[$];

    function void push(fx_result_t result, longint unsigned due);
      jobs.push_back('{result: result, due: due});
    endfunction

    function bit pop_due(longint unsigned cycle, output fx_result_t result);
      int ready_jobs[$];
      int pick;
      result = '0;
      ready_jobs = jobs.find_index(job) with (job.due <= cycle);
      if (ready_jobs.size() == 0) return 0;
      pick   = ready_jobs[$urandom_range(ready_jobs.size()-1)];
      result = jobs[pick].result;
      jobs.delete(pick);
      return 1;
    endfunction
  endclass

endpackage
