// The node pool in retirement order with DELETEs that free nodes, set operations and the earmarks of INSERTs

class fx_pool_test extends fx_nospace_test;
  // AVAILABLE from which 32 INSERTs in flight all hold their nine-node earmarks
  localparam int unsigned EarmarksForAll = 32 * 9;

  function new(fx_env env);
    super.new(env);
  endfunction

  // A height-2 tree whose root holds one leaf per fill, left to right
  task build_leaves(int unsigned tree, int unsigned fills[$]);
    env.builder.dense_ids = 1;
    env.builder.leaf_fills = fills;
    env.builder.root_children_min = fills.size();
    env.builder.root_children_max = fills.size();
    env.build(tree, 2);
    env.builder.leaf_fills.delete();
  endtask

  function fx_cmd delete_in(int unsigned tree, fx_node leaf);
    return cmd(OpDelete, tree, leaf.keys[$urandom_range(leaf.keys.size() - 1)]);
  endfunction

  // Free nodes while idle with limbo empty, from the registers, which must
  // agree with AVAILABLE
  task read_free(string when, output longint free);
    bit [31:0] size, bump, depth, available;
    env.wait_idle();
    wait_limbo_empty(when);
    env.read_reg(fx_regs::PoolSize, size);
    env.read_reg(fx_regs::Bump, bump);
    env.read_reg(fx_regs::StackDepth, depth);
    env.read_reg(fx_regs::Available, available);
    free = longint'(size) - longint'(bump) + longint'(depth);
    if (free != available)
      fx_report::error($sformatf("%s: POOL_SIZE %0d - BUMP %0d + STACK_DEPTH %0d = %0d, AVAILABLE %0d",
                                 when, size, bump, depth, free, available));
  endtask

  // A round whose model fell back to accepting either outcome checked nothing
  function void expect_exact(string round);
    if (env.model.tight || env.model.free_nodes < 0)
      fx_report::error($sformatf("%s: the model lost the exact free count, so no outcome was predicted", round));
  endfunction

  function void expect_one_doorbell(string round, fx_cmd cmds[$]);
    foreach (cmds[i])
      if (cmds[i].post_cycle != cmds[0].post_cycle)
        fx_report::error($sformatf("%s: command %0d of ring %0d was not posted with the first", round, i, cmds[i].ring));
  endfunction

  function void show_cmd(string round, string name, fx_cmd c);
    $display("%s: %s op 0x%02h key 0x%016h posted at %0d, completion seen at %0d: %s", round, name, c.desc.opcode,
             c.desc.key, c.post_cycle, c.done_cycle, fx_cmd::cpl_sprint(c.cpl));
  endfunction

  // Nodes of a tree as the tree checker walks it after a flush
  task tree_nodes(int unsigned tree, output int unsigned nodes);
    bit [31:0] root, info;
    env.drv.write(fx_regs::TreeSel, tree);
    env.read_reg(fx_regs::TreeRoot, root);
    env.read_reg(fx_regs::TreeInfo, info);
    void'(env.tree_check.check(tree, root, info[3:0]));
    nodes = env.tree_check.nodes_seen();
  endtask
endclass

// DELETE D and INSERT X on one ring and one tree with no free node. The
// leftmost leaves LB and LC hold 15 keys each, so D in LB can only merge
// them, which frees one node. X adds a key to the full leaf LA under a root
// with room and needs one node.
class fx_pool_merge_test extends fx_pool_test;
  fx_node leaves[$];
  fx_cmd d, x;

  function new(fx_env env);
    super.new(env);
    min_commands = 2;
  endfunction

  task setup();
    int unsigned tree0[$] = '{0};
    quick_memory();
    build_leaves(0, '{MinFill, MinFill, 22, 22, NodeEntries});
    hand_in();
    leaves = env.builder.images[0].levels[0];
    model_follows(tree0);
    start_pool(0);
    env.balance = 1;
    expect_free("before the commands");
    env.enable_rings(8'h01);
    d = delete_in(0, leaves[0]);
    x = split_insert(0, leaves[leaves.size() - 1]);
  endtask

  task check(string round, fx_node slow_leaf, fx_cmd slow_cmd);
    show_cmd(round, "DELETE D", d);
    show_cmd(round, "INSERT X", x);
    expect_one_doorbell(round, '{d, x});
    expect_slow_read(slow_leaf.id, slow_cmd, round);
    check_counts(round, OpInsert);
    check_counts(round, OpDelete);
    expect_exact(round);
    expect_free($sformatf("%s end", round));
    check_csns();
  endtask
endclass

// D then X, with D's read of LB answered after 400 cycles. In retirement
// order D frees the node first, so X must take it.
class fx_test_pool_delete_before extends fx_pool_merge_test;
  function new(fx_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    slow_node(leaves[0].id);
    mark();
    push(0, d);
    push(0, x);
    settle_latch();
    check("pool_delete_before", leaves[0], d);
    min_commands = pushed;
  endtask
endclass

// X then D, with X's read of LA answered after 400 cycles. In retirement
// order X finds no free node, so it must fail and D still frees one.
class fx_test_pool_delete_after extends fx_pool_merge_test;
  function new(fx_env env);
    super.new(env);
  endfunction

  task body();
    setup();
    slow_node(leaves[leaves.size() - 1].id);
    mark();
    push(0, x);
    push(0, d);
    settle_latch();
    check("pool_delete_after", leaves[leaves.size() - 1], x);
    min_commands = pushed;
  endtask
endclass

// A UNION S whose output leaves exactly one node free, then INSERTs Z1 and
// Z2 into full leaves of one tree on the same ring. The specification
// leaves the output's shape open, so a first UNION of the same inputs into
// another empty tree measures the node count, and the pool is then set to
// that count plus one. That is above 288, where no INSERT waits for the
// pool, so only S being in flight and the one node it leaves keep Z1 and
// Z2 in order. Z1's leaf answers after 400 cycles. In retirement order S
// takes its nodes, Z1 the last one, and Z2 fails.
class fx_test_pool_set_then_inserts extends fx_pool_test;
  localparam int unsigned InputA = 10, InputB = 11, Measured = 12, Output = 13;

  function new(fx_env env);
    super.new(env);
    min_commands = 4;
  endfunction

  task body();
    string round = "pool_set_then_inserts";
    int unsigned tree0[$] = '{0};
    fx_node leaves[$];
    fx_cmd probe, s, z1, z2;
    longint free_before, free_after;
    int unsigned nodes, out_nodes;
    longint unsigned keys;

    quick_memory();
    build_full(tree0);
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = 5;
    env.builder.root_children_max = 5;
    env.build(InputA, 3);
    env.build(InputB, 3);
    hand_in();
    leaves = env.builder.images[0].levels[0];
    leaves.shuffle();
    model_follows(tree0);
    env.balance = 1;
    env.enable_rings(8'h01);

    // The output's node count, on the ample pool
    read_free($sformatf("%s before the measuring UNION", round), free_before);
    probe = set_cmd(OpUnion, InputA, InputB, Measured);
    push(0, probe);
    settle_latch();
    read_free($sformatf("%s after the measuring UNION", round), free_after);
    tree_nodes(Measured, nodes);
    keys = env.model.trees[Measured].size();
    $display("%s: measuring UNION %s, %0d keys on %0d nodes, the pool went from %0d to %0d free", round,
             fx_cmd::cpl_sprint(probe.cpl), keys, nodes, free_before, free_after);
    if (probe.cpl.status != StatusOk || free_before - free_after != nodes ||
        nodes < fx_ref_model::min_nodes(keys) || nodes > fx_ref_model::max_nodes(keys))
      fx_report::error($sformatf("%s: measuring UNION took %0d nodes for an output of %0d nodes and %0d keys (%0d to %0d allowed)",
                                 round, free_before - free_after, nodes, keys, fx_ref_model::min_nodes(keys),
                                 fx_ref_model::max_nodes(keys)));
    if (nodes + 1 < EarmarksForAll)
      fx_report::error($sformatf("%s: %0d output nodes leave the pool below %0d, so the case is not the one meant",
                                 round, nodes, EarmarksForAll));
    env.model.set_nodes[keys] = nodes;

    // Pool of the output plus one node
    env.set_pool_size(env.pool_size - (free_after - (nodes + 1)));
    env.model.free_nodes = nodes + 1;
    expect_free($sformatf("%s start", round));

    slow_node(leaves[0].id);
    s = set_cmd(OpUnion, InputA, InputB, Output);
    z1 = split_insert(0, leaves[0]);
    z2 = split_insert(0, leaves[1]);
    mark();
    push(0, s);
    push(0, z1);
    push(0, z2);
    settle_latch();

    show_cmd(round, "UNION S", s);
    show_cmd(round, "INSERT Z1", z1);
    show_cmd(round, "INSERT Z2", z2);
    expect_one_doorbell(round, '{s, z1, z2});
    expect_slow_read(leaves[0].id, z1, round);
    check_takers(round);
    check_counts(round, OpInsert);
    check_counts(round, OpUnion);
    if (s.cpl.status == StatusOk) begin
      tree_nodes(Output, out_nodes);
      if (out_nodes != nodes)
        fx_report::error($sformatf("%s: UNION S built %0d nodes, the same UNION before built %0d", round, out_nodes, nodes));
    end
    expect_exact(round);
    expect_free($sformatf("%s end", round));
    check_csns();
    min_commands = pushed;
  endtask
endclass

// DELETE D on tree_a, whose leaves all hold 15 keys, so its merge frees one
// node, then UNION S of tree_a and an empty tree_b into an empty tree, all
// on ring 0. After D tree_a holds 44 keys, which fit only two leaves under
// a root, so S needs 3 nodes. The pool holds 2. A SEARCH of tree_a's third
// leaf from ring 1 goes out first and its leaf answers after 400 cycles, so
// the node D frees waits in limbo while the SEARCH runs. In retirement
// order D frees the node before S, so S must complete OK.
class fx_test_pool_set_limbo extends fx_pool_test;
  localparam int unsigned TreeA = 20, TreeB = 21, Output = 22;

  bit watching;
  bit [31:0] limbo_max;
  longint unsigned limbo_first;

  function new(fx_env env);
    super.new(env);
    min_commands = 3;
  endfunction

  // LIMBO_COUNT while the round runs, to show the freed node waited there
  task watch_limbo();
    bit [31:0] limbo;
    while (watching) begin
      env.read_reg(fx_regs::LimboCount, limbo);
      if (limbo != 0 && limbo_max == 0) limbo_first = env.axi.cycle;
      if (limbo > limbo_max) limbo_max = limbo;
    end
  endtask

  task body();
    string round = "pool_set_limbo";
    int unsigned trees[$] = '{TreeA};
    fx_node leaves[$];
    fx_cmd d, s, search;

    quick_memory();
    build_leaves(TreeA, '{MinFill, MinFill, MinFill});
    hand_in();
    leaves = env.builder.images[TreeA].levels[0];
    model_follows(trees);
    start_pool(2);
    env.balance = 1;
    expect_free($sformatf("%s start", round));
    env.enable_rings(8'h03);

    slow_node(leaves[2].id);
    search = cmd(OpSearch, TreeA, leaves[2].keys[$urandom_range(leaves[2].keys.size() - 1)]);
    d = delete_in(TreeA, leaves[0]);
    s = set_cmd(OpUnion, TreeA, TreeB, Output);
    if (env.model.set_need(env.model.trees[TreeA].size() - 1) != 3)
      $fatal(1, "%s: the UNION after D would not need exactly 3 nodes", round);
    mark();
    watching = 1;
    fork
      watch_limbo();
    join_none
    push(1, search);
    env.cycles(40);
    push(0, d);
    push(0, s);
    env.wait_agents();
    watching = 0;
    settle_latch();

    show_cmd(round, "SEARCH", search);
    show_cmd(round, "DELETE D", d);
    show_cmd(round, "UNION S", s);
    $display("%s: LIMBO_COUNT read up to %0d, first nonzero at cycle %0d", round, limbo_max, limbo_first);
    expect_one_doorbell(round, '{d, s});
    expect_slow_read(leaves[2].id, search, round);
    if (limbo_max == 0 || limbo_first > search.done_cycle)
      fx_report::error($sformatf("%s: no freed node was seen in limbo while the SEARCH ran (it completed at cycle %0d)",
                                 round, search.done_cycle));
    check_counts(round, OpDelete);
    check_counts(round, OpUnion);
    expect_exact(round);
    expect_free($sformatf("%s end", round));
    check_csns();
    min_commands = pushed;
  endtask
endclass

// Bursts of INSERTs from eight rings with AVAILABLE just below and then
// just above 288, the level from which 32 INSERTs in flight all hold their
// nine-node earmarks. Each INSERT adds a key to a full leaf under a root
// with room, at most 14 a tree so no root fills, and so each needs one
// node. Leaf latencies are random, so INSERTs of one ring find their leaves
// out of order. The first burst of 40 fits in 287 free nodes, where an
// INSERT may wait for earmarks to be let go. The second starts from 289 and
// is larger than the pool, so it falls through 288 while INSERTs run side
// by side, then below nine free nodes, where every INSERT runs alone, and
// then runs out.
class fx_test_pool_threshold extends fx_pool_test;
  localparam int unsigned Trees = 25;
  localparam int unsigned SplitsPerTree = NodeEntries - 16;
  localparam int unsigned SmallBurst = 5;
  localparam int unsigned LargeBurst = 38;

  int unsigned slot_tree[$];
  fx_node slot_leaf[$];

  function new(fx_env env);
    super.new(env);
    min_commands = NumRings * (SmallBurst + LargeBurst);
  endfunction

  task round(string name, int unsigned per_ring, bit must_run_out);
    bit [7:0] fail_pair = fx_scoreboard::pair_of(OpInsert, StatusNoSpace);
    takers.delete();
    expect_free($sformatf("%s start", name));
    mark();
    for (int p = 0; p < per_ring; p++)
      for (int r = 0; r < NumRings; r++) begin
        int unsigned t = slot_tree.pop_front();
        fx_node leaf = slot_leaf.pop_front();
        slow_node(leaf.id, $urandom_range(200, FastLatency));
        push(r, split_insert(t, leaf));
      end
    settle_latch();

    show(name);
    check_takers(name);
    check_counts(name, OpInsert);
    if (must_run_out && since_mark(env.sb.expected_pairs, expected_mark, fail_pair) == 0)
      fx_report::error($sformatf("%s: the serial order ran out of no INSERT, so the case is not the one meant", name));
    expect_exact(name);
    expect_free($sformatf("%s end", name));
    check_csns();
  endtask

  task body();
    int unsigned trees[$];
    int unsigned order[$];
    int unsigned all_trees[$];
    fx_node all_leaves[$];
    quick_memory();
    for (int t = 0; t < Trees; t++) trees.push_back(t);
    build_full(trees);
    hand_in();

    // Leaves in random order, at most SplitsPerTree of each tree
    foreach (trees[t]) begin
      fx_node leaves[$] = env.builder.images[t].levels[0];
      leaves.shuffle();
      for (int i = 0; i < SplitsPerTree; i++) begin
        order.push_back(order.size());
        all_trees.push_back(t);
        all_leaves.push_back(leaves[i]);
      end
    end
    order.shuffle();
    foreach (order[i]) begin
      slot_tree.push_back(all_trees[order[i]]);
      slot_leaf.push_back(all_leaves[order[i]]);
    end
    if (slot_tree.size() < NumRings * (SmallBurst + LargeBurst)) $fatal(1, "pool_threshold: too few full leaves");

    model_follows(trees);
    env.balance = 1;
    env.enable_rings();

    start_pool(EarmarksForAll - 1);
    round("pool_threshold below", SmallBurst, 0);
    grow_pool(EarmarksForAll + 1 - env.model.free_nodes);
    round("pool_threshold above", LargeBurst, 1);
    min_commands = pushed;
  endtask
endclass

// 32 INSERTs of new keys into leaves with room, four on each ring in one
// doorbell a ring, on a resident tree of 320 keys under memory of 60
// cycles. AVAILABLE reads 300 in the first round and 200 in the second.
// No INSERT takes a node, so AVAILABLE must not move, and 200 nodes cover
// the earmarks of 22 INSERTs at once. Every command is timed as the 70/30
// target times it, from the last read beat of its descriptor to the first
// cycle of its completion write. The 600-cycle limit is that requirement's
// figure, which holds for every command at full load whatever the pool.
class fx_test_pool_short_burst extends fx_pool_test;
  localparam int unsigned Tree = 30;
  localparam int unsigned Leaves = 21;
  localparam int unsigned Keys = 320;
  localparam int unsigned PerRing = 4;
  localparam int unsigned Limit = 600;

  fx_node leaves[$];
  int unsigned next_leaf;

  function new(fx_env env);
    super.new(env);
    min_commands = 2 * NumRings * PerRing;
  endfunction

  // An INSERT of a new key into the next leaf, which the model says takes no node
  function fx_cmd room_insert();
    fx_node leaf = leaves[next_leaf++ % leaves.size()];
    fx_cmd c = insert_into(Tree, leaf);
    int need = env.model.insert_need(Tree, c.desc.key);
    if (need != 0) $fatal(1, "pool_short_burst: INSERT into leaf %0d needs %0d nodes, the test needs 0", leaf.id, need);
    return c;
  endfunction

  // One SEARCH in every leaf, so the root and every leaf are in the cache
  task warm();
    foreach (leaves[i]) push(0, cmd(OpSearch, Tree, leaves[i].keys[0]));
    env.drain();
  endtask

  task round(int unsigned available);
    string name = $sformatf("pool_short_burst AVAILABLE %0d", available);
    fx_cmd burst[NumRings][$];
    int unsigned arrived[NumRings], written[NumRings];
    longint unsigned worst = 0, sum = 0, over = 0, last_post = 0, first_cpl = '1, node_reads;
    bit [31:0] available_start, available_end;

    warm();
    start_pool(available);
    expect_free($sformatf("%s start", name));
    env.read_reg(fx_regs::Available, available_start);
    if (available_start != available) fx_report::error($sformatf("%s: AVAILABLE reads %0d", name, available_start));
    foreach (env.agents[r]) begin
      arrived[r] = env.mem.desc_arrival[r].size();
      written[r] = env.mem.cpl_aw_first[r].size();
    end
    node_reads = env.mem.node_reads;
    takers.delete();
    mark();
    for (int r = 0; r < NumRings; r++)
      for (int p = 0; p < PerRing; p++) begin
        fx_cmd c = room_insert();
        burst[r].push_back(c);
        push(r, c);
      end
    settle_latch();
    node_reads = env.mem.node_reads - node_reads;

    // Port latency of every command of the burst
    for (int r = 0; r < NumRings; r++) begin
      expect_one_doorbell($sformatf("%s ring %0d", name, r), burst[r]);
      if (env.mem.desc_arrival[r].size() != arrived[r] + PerRing ||
          env.mem.cpl_aw_first[r].size() != written[r] + PerRing) begin
        fx_report::error($sformatf("%s ring %0d: %0d descriptors arrived and %0d completions written for %0d commands",
                                   name, r, env.mem.desc_arrival[r].size() - arrived[r],
                                   env.mem.cpl_aw_first[r].size() - written[r], PerRing));
        continue;
      end
      for (int p = 0; p < PerRing; p++) begin
        longint unsigned from = env.mem.desc_arrival[r][arrived[r] + p];
        longint unsigned to = env.mem.cpl_aw_first[r][written[r] + p];
        longint unsigned latency = (to > from) ? to - from : 0;
        if (to <= from)
          fx_report::error($sformatf("%s ring %0d command %0d: completion write at %0d, descriptor at %0d", name, r, p,
                                     to, from));
        sum += latency;
        if (latency > worst) worst = latency;
        if (latency > Limit) over++;
        if (burst[r][p].post_cycle > last_post) last_post = burst[r][p].post_cycle;
        if (to < first_cpl) first_cpl = to;
      end
    end
    $display("LATENCY_POOL_BURST 32 INSERTs into leaves with room, AVAILABLE %0d, 4 posted on each of 8 rings, last descriptor beat to completion write: worst %0d cycles, mean %0.1f, %0d of %0d over %0d (target %0d)",
             available, worst, real'(sum) / (NumRings * PerRing), over, NumRings * PerRing, Limit, Limit);
    $display("%s: last command posted at cycle %0d, first completion written at %0d, %0d node reads during the burst",
             name, last_post, first_cpl, node_reads);
    if (last_post >= first_cpl)
      fx_report::error($sformatf("%s: a completion was written at cycle %0d before the last command was posted at %0d",
                                 name, first_cpl, last_post));
    if (worst > Limit)
      fx_report::error($sformatf("%s: %0d of %0d commands took over %0d cycles, worst %0d", name, over,
                                 NumRings * PerRing, Limit, worst));

    // Results and the pool against the model
    check_counts(name, OpInsert);
    expect_exact(name);
    expect_free($sformatf("%s end", name));
    env.read_reg(fx_regs::Available, available_end);
    if (available_end != available_start)
      fx_report::error($sformatf("%s: AVAILABLE went from %0d to %0d, and no INSERT needed a node", name, available_start,
                                 available_end));
    check_csns();
  endtask

  task body();
    int unsigned tree[$] = '{Tree};
    int unsigned fills[$];
    repeat (Leaves) fills.push_back(MinFill);
    for (int spare = Keys - Leaves * MinFill; spare > 0; spare--) fills[$urandom_range(Leaves - 1)]++;
    build_leaves(Tree, fills);
    hand_in();
    leaves = env.builder.images[Tree].levels[0];
    leaves.shuffle();
    if (env.model.trees[Tree].size() != Keys || env.builder.images[Tree].height != 2)
      $fatal(1, "pool_short_burst: the tree holds %0d keys", env.model.trees[Tree].size());
    model_follows(tree);
    env.balance = 1;
    env.mem.read_latency = 60;
    env.mem.read_jitter = 0;
    env.enable_rings();
    round(300);
    round(200);
    min_commands = pushed;
  endtask
endclass

// Eight DELETEs, one on each ring, each posted with three other commands in
// one doorbell, on a pool with about 100 nodes free. Every DELETE's leaf is
// read for the first time and answers after 400 cycles. Four DELETEs take a
// leaf of MinFill keys whose neighbours hold MinFill too, so each must merge
// and free one node. The other commands are SEARCHes of leaves read before,
// and in every second round two rings also start with an INSERT into a cold
// leaf with room, which answers after 400 cycles and takes no node. The 100
// free nodes cover nine-node earmarks for all ten INSERTs and DELETEs, so no
// INSERT waits. Every command then runs its lookup at once, so every cold
// leaf read of the round must go out before the first of them is answered.
// Each round has two trees of its own.
class fx_test_pool_delete_beside extends fx_pool_test;
  localparam int unsigned Rounds = 6;
  localparam int unsigned Free = 100;
  localparam int unsigned Inserts = 2;

  // Merge trees: 14 leaves of MinFill, DELETEs in leaves 2, 5, 8 and 11,
  // whose neighbours are read by the merges alone
  localparam int unsigned MergeLeaves = 14;
  localparam int unsigned MergeTargets[4] = '{2, 5, 8, 11};
  localparam int unsigned MergeWarm[2] = '{0, 13};

  // Plain trees: 11 leaves above MinFill with room, DELETEs in the odd ones
  // up to 7, INSERTs in 9 and 10
  localparam int unsigned PlainLeaves = 11;
  localparam int unsigned PlainTargets[4] = '{1, 3, 5, 7};
  localparam int unsigned PlainInserts[Inserts] = '{9, 10};
  localparam int unsigned PlainWarm[5] = '{0, 2, 4, 6, 8};

  longint unsigned worst_spread[2];

  function new(fx_env env);
    super.new(env);
    min_commands = Rounds * NumRings * 4;
  endfunction

  function int unsigned merge_tree(int unsigned r);
    return 40 + 2 * r;
  endfunction

  function int unsigned plain_tree(int unsigned r);
    return 41 + 2 * r;
  endfunction

  // A SEARCH of a present or absent key in a leaf in the cache. Tree
  // readers such as COUNT are left out, because each conflicts with every
  // DELETE of its tree and so may hold them in order.
  function fx_cmd lookup_warm(int unsigned tree, fx_node warm[$]);
    fx_node leaf = warm[$urandom_range(warm.size() - 1)];
    if ($urandom_range(1)) return cmd(OpSearch, tree, leaf.keys[$urandom_range(leaf.keys.size() - 1)]);
    return cmd(OpSearch, tree, fresh_key(tree, leaf));
  endfunction

  task round(int unsigned r);
    string name = $sformatf("pool_delete_beside round %0d", r);
    bit with_inserts = r % 2;
    int unsigned trees[2] = '{merge_tree(r), plain_tree(r)};
    fx_node warm[2][$];
    fx_node targets[$], insert_leaves[$];
    int unsigned target_tree[$];
    fx_cmd deletes[$], inserts[$];
    fx_cmd groups[NumRings][$];
    int unsigned rings[$];
    longint unsigned first_read = '1, last_read = 0, free_before = env.model.free_nodes;

    foreach (MergeTargets[i]) begin
      targets.push_back(env.builder.images[trees[0]].levels[0][MergeTargets[i]]);
      target_tree.push_back(trees[0]);
    end
    foreach (PlainTargets[i]) begin
      targets.push_back(env.builder.images[trees[1]].levels[0][PlainTargets[i]]);
      target_tree.push_back(trees[1]);
    end
    if (with_inserts)
      foreach (PlainInserts[i]) insert_leaves.push_back(env.builder.images[trees[1]].levels[0][PlainInserts[i]]);
    foreach (MergeWarm[i]) warm[0].push_back(env.builder.images[trees[0]].levels[0][MergeWarm[i]]);
    foreach (PlainWarm[i]) warm[1].push_back(env.builder.images[trees[1]].levels[0][PlainWarm[i]]);

    // The root and the lookups' leaves into the cache
    foreach (warm[t, i]) push(0, cmd(OpSearch, trees[t], warm[t][i].keys[0]));
    env.drain();
    expect_free($sformatf("%s start", name));
    foreach (targets[i]) slow_node(targets[i].id);
    foreach (insert_leaves[i]) slow_node(insert_leaves[i].id);

    // Each ring: one DELETE among lookups, behind the INSERT on the first rings
    for (int i = 0; i < NumRings; i++) rings.push_back(i);
    rings.shuffle();
    takers.delete();
    mark();
    foreach (targets[i]) begin
      fx_node leaf = targets[i];
      fx_cmd d = cmd(OpDelete, target_tree[i], leaf.keys[$urandom_range(leaf.keys.size() - 1)]);
      fx_cmd group[$];
      deletes.push_back(d);
      for (int k = 0; k < 3; k++) begin
        int unsigned t = $urandom_range(1);
        group.push_back(lookup_warm(trees[t], warm[t]));
      end
      if (i < insert_leaves.size()) begin
        fx_cmd x = insert_into(trees[1], insert_leaves[i]);
        int need = env.model.insert_need(trees[1], x.desc.key);
        if (need != 0) $fatal(1, "%s: INSERT into leaf %0d needs %0d nodes, the test needs 0", name, insert_leaves[i].id, need);
        inserts.push_back(x);
        group[0] = x;
        group.insert(1, d);
      end else begin
        group.insert($urandom_range(3), d);
      end
      foreach (group[k]) push(rings[i], group[k]);
      groups[i] = group;
    end
    settle_latch();

    // Every cold leaf read went out before the first one was answered
    foreach (targets[i]) begin
      show_cmd(name, $sformatf("DELETE ring %0d", deletes[i].ring), deletes[i]);
      expect_slow_read(targets[i].id, deletes[i], name);
    end
    foreach (inserts[i]) begin
      show_cmd(name, $sformatf("INSERT ring %0d", inserts[i].ring), inserts[i]);
      expect_slow_read(insert_leaves[i].id, inserts[i], name);
    end
    foreach (targets[i]) insert_leaves.push_back(targets[i]);
    foreach (insert_leaves[i])
      if (env.mem.node_first_read.exists(insert_leaves[i].id)) begin
        longint unsigned at = env.mem.node_first_read[insert_leaves[i].id];
        if (at < first_read) first_read = at;
        if (at > last_read) last_read = at;
      end
    if (last_read < first_read) last_read = first_read;
    if (last_read - first_read > worst_spread[with_inserts]) worst_spread[with_inserts] = last_read - first_read;
    $display("%s: %0d cold leaves first read from cycle %0d to %0d, %0d cycles apart, each answered after %0d", name,
             insert_leaves.size(), first_read, last_read, last_read - first_read, SlowLatency);
    if (last_read - first_read >= SlowLatency)
      fx_report::error($sformatf("%s: cold leaf reads went out %0d cycles apart, so a command waited for a read answered after %0d",
                                 name, last_read - first_read, SlowLatency));
    foreach (groups[i]) expect_one_doorbell($sformatf("%s ring %0d", name, rings[i]), groups[i]);

    // Results and the pool against the model, with one node back per merge
    check_counts(name, OpDelete);
    if (with_inserts) check_counts(name, OpInsert);
    expect_exact(name);
    if (env.model.free_nodes != free_before + $size(MergeTargets))
      fx_report::error($sformatf("%s: the model frees %0d nodes, the four merges free 4", name,
                                 env.model.free_nodes - free_before));
    expect_free($sformatf("%s end", name));
    check_csns();
  endtask

  task body();
    int unsigned trees[$];
    quick_memory();
    for (int r = 0; r < Rounds; r++) begin
      int unsigned merge_fills[$], plain_fills[$];
      repeat (MergeLeaves) merge_fills.push_back(MinFill);
      repeat (PlainLeaves) plain_fills.push_back($urandom_range(NodeEntries - 1, MinFill + 1));
      build_leaves(merge_tree(r), merge_fills);
      build_leaves(plain_tree(r), plain_fills);
      trees.push_back(merge_tree(r));
      trees.push_back(plain_tree(r));
    end
    hand_in();
    model_follows(trees);
    start_pool(Free);
    env.balance = 1;
    env.enable_rings();
    for (int r = 0; r < Rounds; r++) round(r);
    $display("DELETE_SPREAD widest spread of the cold leaf reads over %0d rounds: %0d cycles with DELETEs and SEARCHes, %0d with two INSERTs too (each read answered after %0d)",
             Rounds, worst_spread[0], worst_spread[1], SlowLatency);
    min_commands = pushed;
  endtask
endclass


// A long SCAN on ring 1 holds back the DELETEs behind it. Each DELETE
// merges two leaves of 15 keys and frees one node, which reaches the stack
// long before the DELETE retires. INSERT E on ring 0 is taken once the
// freed nodes show in AVAILABLE and needs one node of a pool that started
// empty. E's tree also holds the first DELETE, so E's CSN places it in
// retirement order against the DELETEs, and the model replays it there. In
// the last round E waits on ring 0 behind a SEARCH that outlasts the SCAN,
// so it retires after the DELETEs and must take a freed node.
class fx_test_pool_delete_unretired extends fx_pool_test;
  localparam int unsigned Rounds = 4;
  localparam int unsigned Deletes = 10;
  localparam int unsigned ScanLeaves = 22;
  localparam int unsigned ScanFirst = 40;
  localparam int unsigned FillerFirst = 48;
  localparam int unsigned FillerTrees = 4;
  localparam int unsigned FreedShown = 9;
  localparam int unsigned HeadLatency = 20000;

  fx_node fillers[$];
  int unsigned filler_tree[$];

  function new(fx_env env);
    super.new(env);
    min_commands = Rounds * (Deletes + 2);
  endfunction

  function int unsigned delete_tree(int unsigned round, int unsigned i);
    return Deletes * round + i;
  endfunction

  // SCAN of 600 pairs from the first key, every leaf answering slowly
  function fx_cmd slow_scan(int unsigned tree, int unsigned lo, int unsigned hi);
    fx_tree_image img = env.builder.images[tree];
    foreach (img.levels[0][i]) slow_node(img.levels[0][i].id, $urandom_range(hi, lo));
    return scan_cmd(tree, img.levels[0][0].keys[0], '1, 600);
  endfunction

  // INSERTs into full leaves that take every node the serial order left free
  task drain_pool(string name);
    int unsigned n = env.model.free_nodes;
    takers.delete();
    mark();
    if (fillers.size() < n) $fatal(1, "%s: %0d full leaves left for %0d free nodes", name, fillers.size(), n);
    for (int i = 0; i < n; i++) push(2 + i % 6, split_insert(filler_tree.pop_front(), fillers.pop_front()));
    settle_latch();
    check_takers(name);
    check_counts(name, OpInsert);
    expect_exact(name);
    expect_free($sformatf("%s end", name));
  endtask

  task round(int unsigned number, bit late);
    string name = $sformatf("pool_delete_unretired round %0d%s", number, late ? " late" : "");
    fx_node te_leaves[$] = env.builder.images[delete_tree(number, 0)].levels[0];
    bit [7:0] ok_pair = fx_scoreboard::pair_of(OpInsert, StatusOk);
    bit [7:0] fail_pair = fx_scoreboard::pair_of(OpInsert, StatusNoSpace);
    fx_cmd scan, head, e;
    fx_cmd deletes[$];
    bit [31:0] available = 0;
    longint unsigned waited = 0;

    expect_free($sformatf("%s start", name));
    takers.delete();
    mark();

    scan = slow_scan(ScanFirst + 2 * number, 250, 450);
    push(1, scan);
    for (int i = 0; i < Deletes; i++) begin
      fx_cmd d = delete_in(delete_tree(number, i), env.builder.images[delete_tree(number, i)].levels[0][0]);
      deletes.push_back(d);
      push(1, d);
    end

    // Ring 0 holds a SEARCH whose leaf answers well after the SCAN ends, in the late round
    if (late) begin
      fx_node leaf = env.builder.images[ScanFirst + 2 * number + 1].levels[0][0];
      slow_node(leaf.id, HeadLatency);
      head = cmd(OpSearch, ScanFirst + 2 * number + 1, leaf.keys[$urandom_range(leaf.keys.size() - 1)]);
      push(0, head);
    end

    // Freed nodes on the stack while the SCAN runs
    while (!scan.done && waited < 4000) begin
      env.read_reg(fx_regs::Available, available);
      if (available >= FreedShown) break;
      env.cycles(10);
      waited += 10;
    end
    if (available < FreedShown || scan.done)
      fx_report::error($sformatf("%s: AVAILABLE read %0d with the SCAN %s, so the case is not the one meant", name,
                                 available, scan.done ? "done" : "still running"));
    env.cycles($urandom_range(300));
    slow_node(te_leaves[te_leaves.size() - 1].id, $urandom_range(200, FastLatency));
    e = split_insert(delete_tree(number, 0), te_leaves[te_leaves.size() - 1]);
    push(0, e);
    settle_latch();

    show_cmd(name, "SCAN", scan);
    if (late) show_cmd(name, "ring 0 SEARCH", head);
    show_cmd(name, "DELETE D1", deletes[0]);
    show_cmd(name, "INSERT E", e);
    $display("%s: AVAILABLE read %0d before E was posted, E %s D1 on tree %0d by CSN", name, available,
             e.cpl.csn_a < deletes[0].cpl.csn_a ? "ahead of" : "behind", delete_tree(number, 0));
    if (e.post_cycle < deletes[Deletes - 1].post_cycle)
      fx_report::error($sformatf("%s: E was posted before the last DELETE", name));
    if (scan.done_cycle < e.post_cycle)
      fx_report::error($sformatf("%s: the SCAN completed before E was posted, so the case is not the one meant", name));
    if (late) begin
      foreach (deletes[i])
        if (head.done_cycle < deletes[i].done_cycle)
          fx_report::error($sformatf("%s: ring 0's SEARCH completed before DELETE %0d, so the case is not the one meant",
                                     name, i + 1));
      if (since_mark(env.sb.expected_pairs, expected_mark, ok_pair) != 1)
        fx_report::error($sformatf("%s: the serial order does not give E a node, so the case is not the one meant",
                                   name));
    end
    if (since_mark(env.sb.expected_pairs, expected_mark, ok_pair) +
        since_mark(env.sb.expected_pairs, expected_mark, fail_pair) != 1)
      fx_report::error($sformatf("%s: the model replayed no outcome for E", name));
    check_counts(name, OpInsert);
    check_counts(name, OpDelete);
    expect_exact(name);
    expect_free($sformatf("%s end", name));
    check_csns();
    drain_pool($sformatf("%s drain", name));
  endtask

  task body();
    int unsigned trees[$];
    int unsigned filler_ids[$];
    quick_memory();
    for (int r = 0; r < Rounds; r++)
      for (int i = 0; i < Deletes; i++) begin
        int unsigned t = delete_tree(r, i);
        if (i == 0) build_leaves(t, '{MinFill, MinFill, 22, NodeEntries});
        else build_leaves(t, '{MinFill, MinFill, 22});
        trees.push_back(t);
      end
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = ScanLeaves;
    env.builder.root_children_max = ScanLeaves;
    for (int t = ScanFirst; t < ScanFirst + 2 * Rounds; t++) env.build(t, 2);
    for (int t = FillerFirst; t < FillerFirst + FillerTrees; t++) filler_ids.push_back(t);
    build_full(filler_ids);
    hand_in();
    foreach (filler_ids[t]) begin
      fx_node leaves[$] = env.builder.images[filler_ids[t]].levels[0];
      for (int i = 0; i < NodeEntries - 16; i++) begin
        fillers.push_back(leaves[i]);
        filler_tree.push_back(filler_ids[t]);
      end
      trees.push_back(filler_ids[t]);
    end
    model_follows(trees);
    start_pool(0);
    env.balance = 1;
    env.enable_rings();
    for (int r = 0; r < Rounds; r++) round(r, r == Rounds - 1);
    min_commands = pushed;
  endtask
endclass

// Rounds of 32 INSERTs on a pool of about 100 free nodes, some of whose
// lookups end MEM_ERROR at a leaf whose every read fails while the others
// finish their second passes, then a burst of 32 INSERTs into leaves with
// room, four on each ring. Every INSERT here takes no node, so AVAILABLE
// stays put and covers ten earmarks at a time. The burst is the full load
// of the 70/30 target, timed the way that target is timed, and no other
// requirement bounds a command's latency, so its 600 cycles are the bound.
// The same burst runs once before the errors, on nodes read beforehand as
// after them, so a miss that shows only after them points at earmarks that
// outlived their INSERTs.
class fx_test_pool_mark_leak extends fx_pool_test;
  localparam int unsigned Trees = 6;
  localparam int unsigned BadPerTree = 2;
  localparam int unsigned Rounds = 20;
  localparam int unsigned FailingPerRound = 4;
  localparam int unsigned PerRing = 4;
  localparam int unsigned Free = 100;
  localparam int unsigned Limit = 600;
  localparam int unsigned MostKeys = NodeEntries - 1;

  fx_node good[$];
  int unsigned good_tree[$];
  int unsigned good_keys[$];
  fx_node bad[$];
  int unsigned bad_tree[$];

  function new(fx_env env);
    super.new(env);
    min_commands = (Rounds + 2) * NumRings * PerRing + Trees * 14;
  endfunction

  // An INSERT of a new key into a leaf that keeps room after it
  function fx_cmd room_insert();
    for (int tries = 0; tries < 1000; tries++) begin
      int unsigned i = $urandom_range(good.size() - 1);
      fx_cmd c;
      if (good_keys[i] >= MostKeys) continue;
      c = insert_into(good_tree[i], good[i]);
      if (env.model.insert_need(good_tree[i], c.desc.key) != 0)
        $fatal(1, "%s: INSERT into leaf %0d of tree %0d needs a node", env.test_name, good[i].id, good_tree[i]);
      good_keys[i]++;
      return c;
    end
    $fatal(1, "%s: no leaf with room left", env.test_name);
  endfunction

  function fx_cmd failing_insert();
    int unsigned i = $urandom_range(bad.size() - 1);
    fx_cmd c = insert_into(bad_tree[i], bad[i]);
    c.expect_error = 1;
    return c;
  endfunction

  // 32 INSERTs into leaves with room, timed from the last beat of each
  // descriptor to the first cycle of its completion write
  task burst(string name);
    longint unsigned worst = 0, sum = 0;
    int unsigned over = 0;
    expect_free($sformatf("%s start", name));
    mark();
    for (int r = 0; r < NumRings; r++) begin
      env.mem.desc_arrival[r].delete();
      env.mem.cpl_aw_first[r].delete();
    end
    for (int p = 0; p < PerRing; p++) for (int r = 0; r < NumRings; r++) push(r, room_insert());
    settle_latch();
    for (int r = 0; r < NumRings; r++) begin
      if (env.mem.desc_arrival[r].size() != PerRing || env.mem.cpl_aw_first[r].size() != PerRing) begin
        fx_report::error($sformatf("%s: ring %0d had %0d descriptors and %0d completion writes for %0d commands", name,
                                   r, env.mem.desc_arrival[r].size(), env.mem.cpl_aw_first[r].size(), PerRing));
        continue;
      end
      for (int n = 0; n < PerRing; n++) begin
        longint unsigned arrival = env.mem.desc_arrival[r][n], issue = env.mem.cpl_aw_first[r][n];
        longint unsigned latency = (issue > arrival) ? issue - arrival : 0;
        if (issue <= arrival)
          fx_report::error($sformatf("%s: ring %0d command %0d written at %0d, its descriptor at %0d", name, r, n,
                                     issue, arrival));
        sum += latency;
        if (latency > worst) worst = latency;
        if (latency > Limit) over++;
      end
    end
    $display("LATENCY %s: 32 INSERTs into leaves with room, last descriptor beat to completion write: worst %0d cycles, mean %0.1f, %0d over %0d (target %0d)",
             name, worst, real'(sum) / (NumRings * PerRing), over, Limit, Limit);
    check_counts(name, OpInsert);
    if (since_mark(env.sb.expected_pairs, expected_mark, fx_scoreboard::pair_of(OpInsert, StatusOk)) !=
        NumRings * PerRing)
      fx_report::error($sformatf("%s: the serial order does not complete every INSERT OK, so the case is not the one meant",
                                 name));
    if (worst > Limit)
      fx_report::error($sformatf("%s: %0d of %0d INSERTs took over %0d cycles, worst %0d", name, over,
                                 NumRings * PerRing, Limit, worst));
    expect_exact(name);
    expect_free($sformatf("%s end", name));
  endtask

  // Each ring gets four INSERTs, and the failing ones land anywhere
  task leak_round(int unsigned number, ref int unsigned failed);
    string name = $sformatf("pool_mark_leak round %0d", number);
    bit fail_at[NumRings * PerRing];
    int unsigned spots[$];
    for (int i = 0; i < NumRings * PerRing; i++) spots.push_back(i);
    spots.shuffle();
    for (int i = 0; i < FailingPerRound; i++) fail_at[spots[i]] = 1;
    foreach (good[i]) slow_node(good[i].id, $urandom_range(120, FastLatency));
    foreach (bad[i]) slow_node(bad[i].id, $urandom_range(120, FastLatency));
    mark();
    for (int p = 0; p < PerRing; p++)
      for (int r = 0; r < NumRings; r++) begin
        fx_cmd c = fail_at[PerRing * r + p] ? failing_insert() : room_insert();
        push(r, c);
      end
    env.drain();
    planned.delete();
    failed += since_mark(env.sb.pair_count, seen_mark, fx_scoreboard::pair_of(OpInsert, StatusMemError));
    check_counts(name, OpInsert);
  endtask

  task body();
    int unsigned trees[$];
    int unsigned failed = 0;
    quick_memory();
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 16;
    env.builder.root_children_max = 16;
    for (int t = 0; t < Trees; t++) begin
      env.build(t, 2);
      trees.push_back(t);
    end
    hand_in();
    foreach (trees[t]) begin
      fx_node leaves[$] = env.builder.images[t].levels[0];
      leaves.shuffle();
      foreach (leaves[i]) begin
        if (i < BadPerTree) begin
          bad.push_back(leaves[i]);
          bad_tree.push_back(t);
          node_error(leaves[i]);
        end else begin
          good.push_back(leaves[i]);
          good_tree.push_back(t);
          good_keys.push_back(leaves[i].keys.size());
        end
      end
    end
    model_follows(trees);
    start_pool(Free);
    env.balance = 1;
    env.enable_rings();

    // Every healthy node read once, so neither burst meets a cold tree
    foreach (good[i]) push(i % NumRings, cmd(OpSearch, good_tree[i], good[i].keys[0]));
    settle_latch();

    burst("pool_mark_leak before the errors");
    for (int r = 0; r < Rounds; r++) leak_round(r, failed);
    env.mem.clear_block_latency();
    settle_latch();
    $display("pool_mark_leak: %0d INSERTs completed MEM_ERROR over %0d rounds", failed, Rounds);
    if (failed < 60)
      fx_report::error($sformatf("pool_mark_leak: only %0d INSERTs completed MEM_ERROR, so the case is not the one meant",
                                 failed));
    burst("pool_mark_leak after the errors");
    check_csns();
    min_commands = pushed;
  endtask
endclass
