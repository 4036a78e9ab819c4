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
