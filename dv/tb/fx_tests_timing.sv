// Completion backpressure, node reservation races, root changes under lookups, node port load and misses held beside victims

class fx_timing_test extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
  endfunction

  task expect_ring_reg(int unsigned ring, bit [11:0] offset, bit [31:0] value, string what);
    env.expect_reg(fx_regs::ring(ring, offset), value, '1, $sformatf("ring %0d %s", ring, what));
  endtask

  // Registers of a ring at rest against what software posted, saw and returned
  task check_ring_at_rest(int unsigned ring);
    fx_ring_agent a = env.agents[ring];
    expect_ring_reg(ring, fx_regs::SqHead, a.posted_count % a.sq_entries(), "SQ_HEAD at rest");
    expect_ring_reg(ring, fx_regs::SqTail, a.posted_count % a.sq_entries(), "SQ_TAIL at rest");
    expect_ring_reg(ring, fx_regs::CqTail, a.written % a.cq_entries(), "CQ_TAIL at rest");
    expect_ring_reg(ring, fx_regs::CqHead, a.released % a.cq_entries(), "CQ_HEAD at rest");
    expect_ring_reg(ring, fx_regs::RingStatus, 0, "RING_STATUS at rest");
    expect_ring_reg(ring, fx_regs::RingCtrl, 1, "RING_CTRL at rest");
  endtask

  // Every tree's TREE_CSN against the model once all completions are replayed
  task check_csns();
    foreach (env.trees_in_use[i]) begin
      int unsigned t = env.trees_in_use[i];
      env.drv.write(fx_regs::TreeSel, t);
      env.expect_reg(fx_regs::TreeCsn, env.model.csn[t], '1, $sformatf("TREE_CSN of tree %0d", t));
    end
  endtask

  // Completion slots that software still holds go back once the agents idle
  task wait_released();
    for (int i = 0; i < 4000; i++) begin
      bit held = 0;
      foreach (env.agents[r]) if (env.agents[r].consumed != env.agents[r].released) held = 1;
      if (!held) return;
      env.cycles(1);
    end
    fx_report::error("completion slots not returned by the agents");
  endtask
endclass

// 32 commands in flight over eight rings with short completion rings while
// the write channels stall in bursts, with ring restarts and a flush
class fx_test_cpl_backpressure extends fx_timing_test;
  int unsigned trees[$];
  int unsigned next_out = 40;
  int unsigned restarts;
  int unsigned flushes_seen_busy;
  longint unsigned written_at[NumRings];
  longint unsigned full_cycles;

  // Cycles in which some ring's completion entries are all held by software
  task count_full();
    forever begin
      env.cycles(1);
      foreach (env.agents[r])
        if (!env.agents[r].configuring && env.agents[r].written - env.agents[r].released >= env.agents[r].cq_entries()) begin
          full_cycles++;
          break;
        end
    end
  endtask

  function new(fx_env env);
    super.new(env);
    min_commands = 3000;
  endfunction

  function fx_cmd any_cmd();
    int unsigned t = trees[$urandom_range(trees.size() - 1)];
    int unsigned pick = $urandom_range(99);
    bit [7:0] set_ops[3] = '{OpUnion, OpIntersect, OpDifference};
    if (pick < 40) return env.lookup(t);
    if (pick < 60) return ($urandom_range(3) == 0) ? cmd(OpInsert, t, env.pick_key(t)) : insert_new(t);
    if (pick < 78) return delete_existing(t);
    if (pick < 97 || next_out >= NumTrees) return random_scan(t);
    return set_cmd(set_ops[$urandom_range(2)], t, trees[$urandom_range(trees.size() - 1)], next_out++);
  endfunction

  function void load(int unsigned n);
    repeat (n) post(any_cmd());
  endfunction

  // A write of 0 while the ring has traffic, then an enable once the ring
  // is at rest. Descriptors fetched before the stop complete, the rest are
  // posted again from slot 0 after the restart.
  task restart_ring(int unsigned ring);
    fx_ring_agent a = env.agents[ring];
    fx_cmd held[$] = a.to_post;
    bit [31:0] status, head;
    longint unsigned unfetched, fetched;
    int unsigned polls = 0;
    a.to_post.delete();
    env.drv.write(fx_regs::ring(ring, fx_regs::RingCtrl), 0);
    env.expect_reg(fx_regs::ring(ring, fx_regs::RingCtrl), 0, 1, "RING_CTRL.ENABLE after a write of 0");
    do begin
      env.read_reg(fx_regs::ring(ring, fx_regs::RingStatus), status);
      if (++polls > 20000) $fatal(1, "ring %0d stayed active after its stop", ring);
    end while (status[1]);
    env.read_reg(fx_regs::ring(ring, fx_regs::SqHead), head);
    unfetched = (a.posted_count % a.sq_entries() + a.sq_entries() - head) % a.sq_entries();
    fetched = a.posted_count - unfetched;
    for (int i = 0; i < 20000 && a.consumed < fetched; i++) env.cycles(1);
    env.cycles(50);
    if (a.consumed != fetched || a.posted.size() != unfetched)
      fx_report::error($sformatf("ring %0d after its stop: %0d of %0d fetched commands completed, %0d left posted, %0d not fetched",
                                 ring, a.consumed, fetched, a.posted.size(), unfetched));

    // The agent's own CQ_HEAD write must land before the restart
    a.configuring = 1;
    env.cycles(200);
    held = {a.posted, held};
    a.posted.delete();
    a.to_post.delete();
    a.posted_count = 0;
    a.consumed = 0;
    a.released = 0;
    a.written = 0;
    env.mem.clear_range(a.cq_base, 32 * a.cq_entries());
    env.mem.cpl_writes[ring].delete();
    env.sb.reset_ring(ring);
    env.drv.write(fx_regs::ring(ring, fx_regs::RingCtrl), 1);
    env.expect_reg(fx_regs::ring(ring, fx_regs::RingCtrl), 1, 1, "RING_CTRL.ENABLE after a restart at rest");
    expect_ring_reg(ring, fx_regs::SqHead, 0, "SQ_HEAD after the restart");
    expect_ring_reg(ring, fx_regs::SqTail, 0, "SQ_TAIL after the restart");
    expect_ring_reg(ring, fx_regs::CqHead, 0, "CQ_HEAD after the restart");
    expect_ring_reg(ring, fx_regs::CqTail, 0, "CQ_TAIL after the restart");
    expect_ring_reg(ring, fx_regs::RingStatus, 0, "RING_STATUS after the restart");
    a.to_post = held;
    a.configuring = 0;
    written_at[ring] = 0;
    restarts++;
  endtask

  // A flush taken while idle, with commands posted at once. None of them
  // may write its completion while FLUSH_BUSY reads 1.
  task flush_with_traffic(int unsigned n);
    bit [31:0] ctrl, status;
    longint unsigned written_before[NumRings];
    longint unsigned start_cycle, busy_until = 0;
    int unsigned polls = 0;
    env.wait_agents();
    env.wait_idle();
    env.read_reg(fx_regs::Ctrl, ctrl);
    foreach (env.agents[r]) written_before[r] = env.mem.cpl_history[r].size();
    env.drv.write(fx_regs::Ctrl, ctrl | 2);
    start_cycle = env.axi.cycle;
    load(n);
    forever begin
      longint unsigned asked = env.axi.cycle;
      env.read_reg(fx_regs::Status, status);
      if (!status[2]) break;
      busy_until = asked;
      if (++polls > 100000) $fatal(1, "flush did not end");
    end
    if (busy_until != 0) flushes_seen_busy++;
    foreach (env.agents[r])
      for (int i = written_before[r]; i < env.mem.cpl_history[r].size(); i++)
        if (env.mem.cpl_history[r][i].cycle > start_cycle && env.mem.cpl_history[r][i].cycle < busy_until)
          fx_report::error($sformatf("ring %0d completion written at cycle %0d while FLUSH_BUSY read 1 (flush from %0d to at least %0d)",
                                     r, env.mem.cpl_history[r][i].cycle, start_cycle, busy_until));
  endtask

  task phase_end();
    bit [31:0] int_status;
    bit [7:0] ran = 0;
    settle();
    wait_released();
    env.cycles(20);
    foreach (env.agents[r]) begin
      check_ring_at_rest(r);
      if (env.agents[r].written != written_at[r]) ran[r] = 1;
      written_at[r] = env.agents[r].written;
    end
    env.expect_reg(fx_regs::Status, 32'h1, 32'h7, "STATUS idle, no fatal error, no flush");
    env.read_reg(fx_regs::IntStatus, int_status);
    if ((int_status[7:0] & ran) != ran)
      fx_report::error($sformatf("INT_STATUS 0x%08h lacks completion bits of rings 0x%02h", int_status, ran));
    env.drv.write(fx_regs::IntStatus, 32'hff);
    env.expect_reg(fx_regs::IntStatus, 0, 32'hff, "completion bits cleared by a write of 1");
    check_csns();
  endtask

  task body();
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 4;
    for (int t = 0; t < 6; t++) begin
      env.build(t, (t % 3) + 1);
      trees.push_back(t);
    end
    env.hand_in_built();
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 4;
      env.agents[r].cq_log = $urandom_range(3, 2);
      env.agents[r].max_posted = 4;
      env.agents[r].max_batch = 4;
      // Slots go back only after the ring has been quiet a while, so a
      // full completion ring holds the engine for that long
      env.agents[r].release_batch = 1 << 20;
      env.agents[r].release_idle = $urandom_range(150, 10);
    end
    env.enable_rings();
    env.mem.write_stall_max = 200;
    fork
      count_full();
    join_none

    for (int phase = 0; phase < 4; phase++) begin
      env.mem.write_stall_permille = $urandom_range(12, 3);
      env.mem.read_latency = $urandom_range(30, 4);
      env.mem.read_jitter = $urandom_range(20);
      foreach (env.agents[r]) env.agents[r].release_idle = $urandom_range(150, 10);
      case (phase)
        1: begin
          load(400);
          repeat (2) begin
            env.cycles($urandom_range(3000, 500));
            restart_ring($urandom_range(NumRings - 1));
          end
          load(300);
        end
        2: begin
          load(400);
          flush_with_traffic(300);
        end
        default: load(800);
      endcase
      phase_end();
    end
    env.mem.write_stall_max = 0;
    $display("cpl_backpressure: %0d write stall bursts, %0d ring restarts, flush seen busy %0d times, %0d cycles with a full completion ring",
             env.mem.write_stalls, restarts, flushes_seen_busy, full_cycles);
    if (env.mem.write_stalls < 20) fx_report::error("fewer than 20 write stall bursts");
    if (full_cycles == 0) fx_report::error("no completion ring ran full");
    min_commands = pushed;
  endtask
endclass

// Reservations that meet near the last free nodes of a small pool
//
// Interface specification, section Commands: "An INSERT completes NO_SPACE
// only when the free nodes cannot hold the nodes it needs at its leaf while
// no other command holds a node reservation and no freed node waits in
// limbo. An INSERT that finds the pool short while others hold reservations
// or limbo is not empty waits until they settle and then tries again, so
// every NO_SPACE matches a serial execution of the commands." Section Set
// operations: "If the nodes that the output needs cannot be reserved it
// completes NO_SPACE." Section Ordering: retirement is the linearization
// point, and one ring retires in ring order.
//
// So an INSERT's outcome must fit a serial order, while a set operation may
// also fail against reservations and limbo of commands beside it. We accept
// a round when one serial order exists that agrees with ring order, with
// the CSN order of the split tree and with every outcome, with the nodes
// that the DELETEs freed placed anywhere in it. Which of two racing
// commands gets the last node is free, and so is whether a DELETE's merge
// lands before or after an INSERT on another ring.
class fx_test_reserve_contention extends fx_timing_test;
  localparam int unsigned Rounds = 12;

  fx_cmd inserts[$];
  fx_cmd deletes[$];
  fx_cmd set_op;
  int unsigned rounds_with_no_space;
  int unsigned rounds_with_both;
  int unsigned set_no_space_loose;

  function new(fx_env env);
    super.new(env);
    min_commands = 200;
  endfunction

  task read_pool(output longint unsigned size, output longint unsigned bump, output longint unsigned depth,
                 output longint unsigned limbo, output longint unsigned available);
    bit [31:0] value;
    env.read_reg(fx_regs::PoolSize, value);
    size = value;
    env.read_reg(fx_regs::Bump, value);
    bump = value;
    env.read_reg(fx_regs::StackDepth, value);
    depth = value;
    env.read_reg(fx_regs::LimboCount, value);
    limbo = value;
    env.read_reg(fx_regs::Available, value);
    available = value;
  endtask

  // Free nodes while idle with limbo empty, checked against AVAILABLE
  task free_now(string when, output longint unsigned free);
    longint unsigned size, bump, depth, limbo, available;
    env.wait_idle();
    wait_limbo_empty(when);
    read_pool(size, bump, depth, limbo, available);
    free = size - bump + depth;
    if (available != free)
      fx_report::error($sformatf("%s: AVAILABLE %0d, POOL_SIZE %0d - BUMP %0d + STACK_DEPTH %0d = %0d",
                                 when, available, size, bump, depth, free));
  endtask

  function bit overlaps(fx_cmd a, fx_cmd b);
    return a.post_cycle <= b.done_cycle && b.post_cycle <= a.done_cycle;
  endfunction

  // The serial order search. Split-tree events go in CSN order, and between
  // two of them any number of freed nodes and the set operation may go.
  function bit serial_fits(longint unsigned free0, longint unsigned freed, fx_cmd events[$], bit set_placed,
                           bit set_ok, longint unsigned set_need_lo, longint unsigned set_need_hi,
                           output string why);
    bit reach[2][];
    longint unsigned ok_before = 0;
    why = "";
    reach[0] = new[freed + 1];
    reach[1] = new[freed + 1];
    reach[0][0] = 1;
    if (!set_placed) reach[1][0] = 1;
    for (int g = 0; g <= events.size(); g++) begin
      // Frees and the set operation in the gap before event g
      for (longint unsigned d = 0; d <= freed; d++) begin
        if (reach[0][d]) begin
          longint f = longint'(free0) - longint'(ok_before) + longint'(d);
          if (d < freed) reach[0][d + 1] = 1;
          if (set_ok ? f >= longint'(set_need_lo) : f < longint'(set_need_hi)) reach[1][d] = 1;
        end
        if (reach[1][d] && d < freed) reach[1][d + 1] = 1;
      end
      if (g == events.size()) break;

      // Event g
      for (int s = 0; s < 2; s++)
        for (longint unsigned d = 0; d <= freed; d++) begin
          longint f;
          if (!reach[s][d]) continue;
          f = longint'(free0) - longint'(ok_before) + longint'(d) - ((s && set_ok && set_placed) ? longint'(set_need_lo) : 0);
          if (events[g].cpl.status == StatusOk ? f < 1 : f >= 1) reach[s][d] = 0;
        end
      if (events[g].cpl.status == StatusOk) ok_before++;
    end
    if (!reach[1][freed]) begin
      why = $sformatf("no serial order fits %0d free nodes at the start, %0d freed by DELETEs, %0d split INSERTs",
                      free0, freed, events.size());
      return 0;
    end
    return 1;
  endfunction

  task round(int unsigned r);
    int unsigned tree_a = 5 * r, tree_b = 5 * r + 1, in1 = 5 * r + 2, in2 = 5 * r + 3, out = 5 * r + 4;
    int unsigned mode = r % 3;
    fx_tree_image img;
    fx_node full[$], leaves_b[$];
    fx_cmd order[$], events[$];
    longint unsigned free0, free_end, taken = 0, freed, result_keys, need_lo, need_hi, set_need;
    longint unsigned size, bump, depth, limbo, available;
    int unsigned insert_count = $urandom_range(8, 4);
    bit set_ok, set_placed, no_space_seen = 0, ok_seen = 0;
    string why;
    fx_tree_map expected_out = new();

    // Trees of the round on a large pool
    env.set_pool_size(fx_layout::PoolNodes);
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = 12;
    env.builder.root_children_max = 16;
    env.build(tree_a, 2);
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 6;
    env.build(tree_b, 2);
    env.builder.root_leaf_fill = $urandom_range(30, 10);
    env.build(in1, 1);
    env.builder.root_leaf_fill = $urandom_range(30, 10);
    env.build(in2, 1);
    env.builder.root_leaf_fill = 0;
    env.hand_in_built();
    env.use_tree(out);
    img = env.builder.images[tree_a];
    foreach (img.levels[0][i]) full.push_back(img.levels[0][i]);
    full.shuffle();
    leaves_b = env.builder.images[tree_b].levels[0];
    leaves_b.shuffle();

    // Nodes the set operation's output can take
    set_op = null;
    if (mode != 2) begin
      bit [7:0] op = $urandom_range(1) ? OpUnion : OpDifference;
      foreach (env.model.trees[in1].kv[k])
        if (op == OpUnion || !env.model.trees[in2].kv.exists(k)) expected_out.put(k, 0);
      if (op == OpUnion) foreach (env.model.trees[in2].kv[k]) expected_out.put(k, 0);
      result_keys = expected_out.size();
      need_lo = fx_ref_model::min_nodes(result_keys);
      need_hi = fx_ref_model::max_nodes(result_keys);
      set_op = set_cmd(op, in1, in2, out);
    end else begin
      need_lo = 0;
      need_hi = 0;
    end

    // A pool a few nodes short of what the round could take
    env.check_trees();
    free_now($sformatf("round %0d before", r), free0);
    begin
      longint want = longint'(insert_count + need_lo) - $urandom_range(4, 1);
      bit [31:0] stack;
      env.read_reg(fx_regs::StackDepth, stack);
      depth = stack;
      if (want < longint'(depth)) want = depth;
      env.set_pool_size(env.tree_check.bump + (want - depth));
    end
    free_now($sformatf("round %0d start", r), free0);

    // Commands of the round, in a random order with gaps of 0 to 6 cycles
    inserts.delete();
    deletes.delete();
    for (int i = 0; i < insert_count; i++) begin
      fx_cmd c = insert_into(tree_a, full[i]);
      inserts.push_back(c);
      order.push_back(c);
    end
    if (mode != 1)
      for (int i = 0; i < 4 && i < leaves_b.size(); i++) begin
        fx_cmd c = cmd(OpDelete, tree_b, leaves_b[i].keys[$urandom_range(leaves_b[i].keys.size() - 1)]);
        deletes.push_back(c);
        order.push_back(c);
      end
    if (set_op != null) order.push_back(set_op);
    order.shuffle();
    foreach (order[i]) begin
      if (order[i] == set_op) begin
        push(4, set_op);
        push(4, cmd(OpMin, out, 0));
        push(4, cmd(OpCount, out, 0, '1));
      end else if (order[i].desc.opcode == OpDelete) begin
        push(5 + $urandom_range(1), order[i]);
      end else begin
        push($urandom_range(3), order[i]);
        push(7, cmd(OpSearch, tree_a, order[i].desc.key));
      end
      if ($urandom_range(2) == 0) push(7, env.lookup(tree_b));
      env.cycles($urandom_range(6));
    end
    settle_latch();

    // The output's nodes, walked after the flush of the tree check
    set_ok = set_op != null && set_op.cpl.status == StatusOk;
    set_placed = set_op != null;
    set_need = 0;
    if (set_ok) begin
      bit [31:0] root, info;
      env.drv.write(fx_regs::TreeSel, out);
      env.read_reg(fx_regs::TreeRoot, root);
      env.read_reg(fx_regs::TreeInfo, info);
      void'(env.tree_check.check(out, root, info[3:0]));
      set_need = env.tree_check.nodes_seen();
      if (set_need < need_lo || set_need > need_hi)
        fx_report::error($sformatf("round %0d: output of %0d keys on %0d nodes, a well-formed tree takes %0d to %0d",
                                   r, result_keys, set_need, need_lo, need_hi));
      need_lo = set_need;
      need_hi = set_need;
      taken += set_need;
    end

    // A set operation may fail against reservations and limbo of commands
    // beside it, and then it takes no place in the serial order
    if (set_op != null && set_op.cpl.status == StatusNoSpace) begin
      bit beside = 0;
      foreach (inserts[i]) if (overlaps(inserts[i], set_op)) beside = 1;
      foreach (deletes[i]) if (deletes[i].post_cycle <= set_op.done_cycle) beside = 1;
      if (beside) begin
        set_placed = 0;
        set_no_space_loose++;
      end
    end
    if (set_op != null && !(set_op.cpl.status inside {StatusOk, StatusNoSpace}))
      fx_report::error($sformatf("round %0d: set operation completed with status %0d", r, set_op.cpl.status));

    // Split INSERTs in CSN order, each failure after the writer of its CSN
    events = inserts;
    events.sort() with (2 * longint'(item.cpl.csn_a) + (item.cpl.status == StatusOk ? 0 : 1));
    foreach (events[i]) begin
      if (events[i].cpl.status == StatusOk) begin
        taken++;
        ok_seen = 1;
      end else if (events[i].cpl.status == StatusNoSpace) begin
        no_space_seen = 1;
      end else begin
        fx_report::error($sformatf("round %0d: split INSERT completed with status %0d", r, events[i].cpl.status));
      end
    end

    // Ring order: a failed INSERT that reports CSN c comes after the writer of c
    foreach (inserts[i])
      foreach (inserts[j])
        if (inserts[i].ring == inserts[j].ring && inserts[i].seq < inserts[j].seq &&
            inserts[i].cpl.status == StatusNoSpace && inserts[j].cpl.status == StatusOk &&
            inserts[j].cpl.csn_a <= inserts[i].cpl.csn_a)
          fx_report::error($sformatf("round %0d ring %0d: NO_SPACE INSERT seq %0d saw CSN %0d made by INSERT seq %0d behind it",
                                     r, inserts[i].ring, inserts[i].seq, inserts[i].cpl.csn_a, inserts[j].seq));

    free_now($sformatf("round %0d end", r), free_end);
    if (longint'(free_end) + longint'(taken) < longint'(free0)) begin
      fx_report::error($sformatf("round %0d: %0d free at the start, %0d taken, %0d free at the end",
                                 r, free0, taken, free_end));
      freed = 0;
    end else begin
      freed = free_end + taken - free0;
    end
    if (freed > 2 * deletes.size())
      fx_report::error($sformatf("round %0d: %0d nodes freed by %0d DELETEs", r, freed, deletes.size()));
    // A failure while nodes stayed unused through the whole round fits no
    // order at all, whatever the ring order and CSNs say
    if (no_space_seen && longint'(free0) - longint'(taken) >= 1)
      fx_report::error($sformatf("round %0d: INSERT completed NO_SPACE, yet %0d of %0d free nodes were never taken",
                                 r, free0 - taken, free0));
    if (set_placed && !set_ok && longint'(free0) - longint'(taken) >= longint'(need_hi))
      fx_report::error($sformatf("round %0d: set operation completed NO_SPACE, yet %0d free nodes were never taken and it needs at most %0d",
                                 r, free0 - taken, need_hi));
    if (!serial_fits(free0, freed, events, set_placed, set_ok, need_lo, need_hi, why)) begin
      string text = "";
      foreach (events[i])
        text = {text, $sformatf("\n    ring %0d seq %0d key 0x%016h csn %0d status %0d, posted at cycle %0d, completion seen at %0d",
                                events[i].ring, events[i].seq, events[i].desc.key, events[i].cpl.csn_a,
                                events[i].cpl.status, events[i].post_cycle, events[i].done_cycle)};
      if (set_op != null)
        text = {text, $sformatf("\n    set operation status %0d, %0d result keys, %0d to %0d nodes", set_op.cpl.status,
                                result_keys, need_lo, need_hi)};
      fx_report::error($sformatf("round %0d: %s%s", r, why, text));
    end
    $display("reserve_contention round %0d: %0d free, %0d split INSERTs (%0d OK), set operation %s, %0d DELETEs freed %0d",
             r, free0, inserts.size(), taken - set_need, set_op == null ? "none" : set_op.cpl.status == StatusOk ?
             $sformatf("OK on %0d nodes", set_need) : "NO_SPACE", deletes.size(), freed);
    if (no_space_seen) rounds_with_no_space++;
    if (no_space_seen && ok_seen) rounds_with_both++;
  endtask

  task body();
    env.balance = 1;
    env.model.tight = 1;
    env.model.free_nodes = -1;
    env.enable_rings();
    for (int r = 0; r < Rounds; r++) round(r);
    $display("reserve_contention: %0d rounds with a NO_SPACE INSERT, %0d with both outcomes, %0d set operation NO_SPACE beside reservations",
             rounds_with_no_space, rounds_with_both, set_no_space_loose);
    if (rounds_with_no_space == 0) fx_report::error("no round ran out of nodes");
    min_commands = pushed;
  endtask
endclass

// A root leaf kept at 29 to 31 keys, so inserts split the root and deletes
// collapse it, with lookups from other rings at every offset around the change
class fx_test_root_change_lookups extends fx_timing_test;
  localparam int unsigned Trees = 4;
  localparam int signed OffsetLo = -8;
  localparam int signed OffsetHi = 40;

  key_t keys[Trees][$];
  int unsigned step[Trees];
  int unsigned offsets_hit[int];
  int unsigned after_completion;
  int unsigned heights_checked[2];

  function new(fx_env env);
    super.new(env);
    min_commands = 2000;
  endfunction

  function key_t new_key(int unsigned t);
    key_t k;
    do k = {$urandom, $urandom}; while (env.model.trees[t].kv.exists(k) || planned.exists(k));
    foreach (keys[t][i]) if (keys[t][i] == k) return new_key(t);
    return k;
  endfunction

  // Lookups whose answers the change moves: its own key, neighbours, ends
  // and the middle of the leaf where the split or merge falls
  function fx_cmd around(int unsigned t, key_t k);
    key_t sorted[$] = keys[t];
    key_t mid;
    sorted.sort();
    mid = sorted.size() ? sorted[sorted.size() / 2] : 0;
    case ($urandom_range(9))
      0: return cmd(OpSearch, t, k);
      1: return cmd(OpPred, t, k + $urandom_range(1));
      2: return cmd(OpSucc, t, k - $urandom_range(1));
      3: return cmd(OpMin, t, 0);
      4: return cmd(OpMax, t, 0);
      5: return cmd(OpCount, t, 0, '1);
      6: return cmd(OpCount, t, mid, k);
      7: return cmd($urandom_range(1) ? OpPred : OpSucc, t, mid);
      8: return cmd(OpSearch, t, sorted.size() ? sorted[$urandom_range(sorted.size() - 1)] : k);
      default: return cmd(OpSearch, t, mid);
    endcase
  endfunction

  function void lookups(int unsigned t, key_t k, int unsigned n);
    repeat (n) begin
      int unsigned ring;
      do ring = $urandom_range(NumRings - 1); while (ring == t);
      push(ring, around(t, k));
    end
  endfunction

  // One change on tree t: two INSERTs take 29 keys to 31 and split the
  // root, two DELETEs take it back to 29 and leave one leaf
  function fx_cmd change(int unsigned t, output key_t k);
    fx_cmd c;
    if (step[t] % 4 < 2) begin
      k = new_key(t);
      keys[t].push_back(k);
      c = cmd(OpInsert, t, k);
    end else begin
      int unsigned at = $urandom_range(keys[t].size() - 1);
      k = keys[t][at];
      keys[t].delete(at);
      c = cmd(OpDelete, t, k);
    end
    step[t]++;
    return c;
  endfunction

  task trial(int unsigned t, int offset, bit wait_done);
    key_t k;
    fx_cmd c = change(t, k);
    if (wait_done) begin
      push(t, c);
      for (int i = 0; i < 100000 && !c.done; i++) env.cycles(1);
      lookups(t, k, 4);
      after_completion++;
      return;
    end
    if (offset < 0) begin
      lookups(t, k, 3);
      env.cycles(-offset);
      push(t, c);
    end else begin
      push(t, c);
      env.cycles(offset);
      lookups(t, k, 3);
    end
    offsets_hit[offset]++;
  endtask

  // Height is fixed at 31 keys (two leaves) and at 29 (one leaf)
  task check_heights();
    for (int t = 0; t < Trees; t++) begin
      int unsigned n = env.model.trees[t].size();
      if (n != 29 && n != 31) continue;
      env.drv.write(fx_regs::TreeSel, t);
      env.expect_reg(fx_regs::TreeInfo, (n == 31) ? 2 : 1, 32'hf, $sformatf("height of tree %0d at %0d keys", t, n));
      heights_checked[n == 31]++;
    end
  endtask

  task body();
    int unsigned sweeps = 0;
    env.builder.root_leaf_fill = 29;
    for (int t = 0; t < Trees; t++) begin
      env.build(t, 1);
      keys[t] = env.key_list[t];
    end
    env.hand_in_built();
    env.enable_rings();

    for (int offset = OffsetLo; offset <= OffsetHi; offset++) begin
      env.mem.read_jitter = (offset % 3 == 0) ? 20 : 3;
      for (int t = 0; t < Trees; t++) trial(t, offset, 0);
      for (int t = 0; t < Trees; t++) trial(t, 0, 1);
      sweeps++;

      // Every tree is two steps further, so all stand at 29 or 31 keys
      if (sweeps % 3 == 0) begin
        settle_latch();
        check_heights();
      end
    end
    settle_latch();
    check_heights();
    for (int o = OffsetLo; o <= OffsetHi; o++)
      if (!offsets_hit.exists(o)) fx_report::error($sformatf("offset %0d never run", o));
    if (heights_checked[0] == 0 || heights_checked[1] == 0)
      fx_report::error($sformatf("heights checked at 29 keys %0d times and at 31 keys %0d times", heights_checked[0],
                                 heights_checked[1]));

    // Down to empty, with MIN, MAX and neighbour probes during the last
    // DELETEs and right after the last one completed
    for (int t = 0; t < Trees; t++) begin
      key_t gone[$] = keys[t];
      fx_cmd last;
      gone.shuffle();
      foreach (gone[i]) begin
        last = cmd(OpDelete, t, gone[i]);
        push(t, last);
        if (i + 4 > gone.size()) begin
          lookups(t, gone[i], 2);
          push((t + 1) % NumRings, cmd(OpMin, t, 0));
          push((t + 2) % NumRings, cmd(OpMax, t, 0));
        end
      end
      keys[t].delete();
      for (int i = 0; i < 100000 && !last.done; i++) env.cycles(1);
      push((t + 3) % NumRings, cmd(OpMin, t, 0));
      push((t + 4) % NumRings, cmd(OpMax, t, 0));
      push((t + 5) % NumRings, cmd(OpPred, t, gone[0]));
      push((t + 6) % NumRings, cmd(OpSucc, t, gone[0]));
      push((t + 7) % NumRings, cmd(OpSearch, t, gone[gone.size() - 1]));
      push((t + 1) % NumRings, cmd(OpCount, t, 0, '1));
      push((t + 2) % NumRings, cmd(OpSucc, t, 0));
      push((t + 3) % NumRings, cmd(OpPred, t, '1));
    end
    settle_latch();
    for (int t = 0; t < Trees; t++) begin
      env.drv.write(fx_regs::TreeSel, t);
      env.expect_reg(fx_regs::TreeInfo, 0, 32'hf, $sformatf("height of emptied tree %0d", t));
      env.expect_reg(fx_regs::TreeRoot, NodeNone, '1, $sformatf("root of emptied tree %0d", t));
    end
    $display("root_change_lookups: offsets %0d to %0d, %0d trials after a completion, heights checked %0d and %0d times",
             OffsetLo, OffsetHi, after_completion, heights_checked[0], heights_checked[1]);
    min_commands = pushed;
  endtask
endclass

// Lookups, updates and scans on the same three trees at once, so the
// search, update and scan node ports all stay busy, under varied latency
class fx_test_port_mix_saturation extends fx_perf_test;
  localparam int unsigned Trees = 3;
  int unsigned next_out = 20;
  longint unsigned pushed;

  function new(fx_env env);
    super.new(env);
    min_commands = 6000;
  endfunction

  function void put(int unsigned ring, fx_cmd c);
    env.agents[ring].push(c);
    pushed++;
  endfunction

  task body();
    int unsigned bound = 36;
    longint unsigned watchdog = 100000;
    longint unsigned worst = 0;
    fx_cmd worst_cmd;
    int unsigned latencies[5] = '{4, 20, 60, 10, 40};
    void'($value$plusargs("PORT_WAIT_BOUND=%d", bound));
    void'($value$plusargs("CMD_WATCHDOG=%d", watchdog));

    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 4;
    for (int t = 0; t < Trees; t++) env.build(t, 3);
    env.hand_in_built();
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 7;
      env.agents[r].cq_log = 7;
      env.agents[r].max_batch = 4;
      env.agents[r].max_posted = 4;
    end
    env.enable_rings(8'hff);
    watch();
    fx_perf_log::wait_bound = bound;

    // Rings 0 and 1 update, 2 and 3 scan and merge, 4 to 7 look up
    foreach (latencies[phase]) begin
      env.mem.read_latency = latencies[phase];
      env.mem.read_jitter = $urandom_range(30);
      env.mem.interleave = $urandom_range(3) != 0;
      repeat (300) begin
        int unsigned t = $urandom_range(Trees - 1);
        fx_cmd c;
        case ($urandom_range(5))
          0, 1, 2: c = cmd(OpInsert, t, {$urandom, $urandom});
          3: c = cmd(OpInsert, t, env.pick_key(t));
          default: c = cmd(OpDelete, t, env.pick_key(t));
        endcase
        put($urandom_range(1), c);
      end
      repeat (60) begin
        int unsigned a = $urandom_range(Trees - 1), b = $urandom_range(Trees - 1);
        fx_cmd c;
        if ($urandom_range(4) == 0 && next_out < NumTrees) begin
          bit [7:0] ops[3] = '{OpUnion, OpIntersect, OpDifference};
          c = set_cmd(ops[$urandom_range(2)], a, b, next_out++);
        end else begin
          c = scan_cmd(a, env.pick_key(a), '1, $urandom_range(600, 50));
        end
        put(2 + $urandom_range(1), c);
      end
      repeat (800) put(4 + $urandom_range(3), env.lookup($urandom_range(Trees - 1)));
      env.drain();
      env.refresh_keys();
    end

    foreach (env.agents[r])
      foreach (env.agents[r].done_list[i]) begin
        fx_cmd c = env.agents[r].done_list[i];
        if (c.done_cycle - c.post_cycle > worst) begin
          worst = c.done_cycle - c.post_cycle;
          worst_cmd = c;
        end
      end
    $display("port_mix_saturation: worst command %0d cycles from posting to completion (watchdog %0d)", worst, watchdog);
    if (worst > watchdog) fx_report::error($sformatf("a command took %0d cycles, watchdog %0d: %s", worst, watchdog, worst_cmd.sprint()));
    $display("PORT_WAIT search port: worst %0d cycles, %0d of %0d requests over %0d", fx_perf_log::port_worst[0],
             fx_perf_log::port_over[0], fx_perf_log::port_requests[0], bound);
    $display("  update port: %0d requests, worst %0d cycles", fx_perf_log::port_requests[1], fx_perf_log::port_worst[1]);
    $display("  scan port: %0d requests, worst %0d cycles", fx_perf_log::port_requests[2], fx_perf_log::port_worst[2]);
    foreach (fx_perf_log::port_requests[p])
      if (fx_perf_log::port_requests[p] == 0) fx_report::error($sformatf("node port %0d made no request", p));
    if (fx_perf_log::port_over[0] != 0)
      fx_report::error($sformatf("%0d search port requests waited longer than %0d cycles, worst %0d",
                                 fx_perf_log::port_over[0], bound, fx_perf_log::port_worst[0]));
    env.check_trees();
    min_commands = pushed;
  endtask
endclass

// Filled by the border watch bound into fx_top
class fx_border_log;
  static bit present;
  static longint unsigned victims_beside_held_miss;
  static longint unsigned first_at;
  static longint unsigned first_shown_at;
  static longint unsigned longest_hold;
endclass

// Dirty victims that leave for the memory unit while a miss shown before
// them waits on a stalled read channel. Four trees of 2,500 keys take every
// command kind from eight rings at full rate, and each AXI channel stalls
// in stretches of 40 to 600 cycles.
class fx_test_miss_beside_victim extends fx_update_test;
  localparam int unsigned Trees = 4;
  localparam int unsigned Leaves = 150;
  localparam int unsigned Channels = 5;
  bit stalls_on;
  longint unsigned stalls[Channels];
  longint unsigned pushed;

  function new(fx_env env);
    super.new(env);
  endfunction

  function void set_channel(int unsigned channel, int unsigned pct);
    case (channel)
      0: env.mem.ar_ready_pct = pct;
      1: env.mem.r_valid_pct = pct;
      2: env.mem.aw_ready_pct = pct;
      3: env.mem.w_ready_pct = pct;
      default: env.mem.b_valid_pct = pct;
    endcase
  endfunction

  task stall_channel(int unsigned channel);
    while (stalls_on) begin
      env.cycles($urandom_range(900, 100));
      if (!stalls_on) break;
      set_channel(channel, 0);
      env.cycles($urandom_range(600, 40));
      set_channel(channel, 100);
      stalls[channel]++;
    end
  endtask

  // 150 leaves of 16 or 17 keys, 2,500 in all, so that the four trees hold
  // more nodes than the node cache has lines
  function void plan_tree();
    int unsigned fills[$];
    for (int i = 0; i < Leaves; i++) fills.push_back(i < Leaves / 3 ? 16 : 17);
    fills.shuffle();
    env.builder.leaf_fills = fills;
    env.builder.inner_fills = '{30, 30, 30, 30, 30};
  endfunction

  function fx_cmd any_command(int unsigned tree);
    int unsigned pick = $urandom_range(99);
    if (pick < 30) return env.lookup(tree);
    if (pick < 50) return insert_new(tree);
    if (pick < 60) return cmd(OpInsert, tree, env.pick_key(tree));
    if (pick < 88) return delete_existing(tree);
    return random_scan(tree);
  endfunction

  task body();
    string channel_names[Channels] = '{"AR", "R", "AW", "W", "B"};
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 5;
    env.builder.root_children_max = 5;
    for (int t = 0; t < Trees; t++) begin
      plan_tree();
      env.build(t, 3);
      if (env.model.trees[t].size() != 2500)
        fx_report::error($sformatf("tree %0d built with %0d keys", t, env.model.trees[t].size()));
    end
    env.hand_in_built();
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 7;
      env.agents[r].cq_log = 7;
      env.agents[r].max_batch = 16;
    end
    env.mem.read_latency = 10;
    env.mem.read_jitter = 100;
    env.enable_rings();

    stalls_on = 1;
    for (int c = 0; c < Channels; c++) begin
      automatic int unsigned channel = c;
      fork
        stall_channel(channel);
      join_none
    end

    for (int phase = 0; phase < 5; phase++) begin
      repeat (800) begin
        post_any(any_command($urandom_range(Trees - 1)));
        pushed++;
      end
      settle();
      $display("phase %0d: %0d done, keys %0d %0d %0d %0d, %0d victims beside a held miss", phase,
               env.completed(), env.model.trees[0].size(), env.model.trees[1].size(),
               env.model.trees[2].size(), env.model.trees[3].size(),
               fx_border_log::victims_beside_held_miss);
    end
    stalls_on = 0;
    for (int c = 0; c < Channels; c++) set_channel(c, 100);

    foreach (stalls[c]) begin
      $display("%s channel: %0d stalls", channel_names[c], stalls[c]);
      if (stalls[c] == 0) fx_report::error($sformatf("the %s channel never stalled", channel_names[c]));
    end
    if (!fx_border_log::present) fx_report::error("the border watch is not bound into fx_top");
    $display("miss_beside_victim: %0d victims left beside a held miss, the first at cycle %0d beside a miss shown at cycle %0d, longest hold %0d cycles",
             fx_border_log::victims_beside_held_miss, fx_border_log::first_at, fx_border_log::first_shown_at,
             fx_border_log::longest_hold);
    if (fx_border_log::victims_beside_held_miss == 0)
      fx_report::error("no victim entered the write-back register beside a held miss");
    min_commands = pushed;
  endtask
endclass
