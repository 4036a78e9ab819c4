// Leaf splits under many parents at once, across parent boundaries, beside cascades and merges, and on a short pool

class fx_split_test extends fx_pool_test;
  function new(fx_env env);
    super.new(env);
  endfunction

  // Four commands posted on each ring at most, so 32 are in flight
  function void full_load();
    foreach (env.agents[r]) env.agents[r].max_posted = 4;
  endfunction

  // A level-1 fill that is full, has one entry free, or has random room
  function int unsigned parent_fill();
    case ($urandom_range(3))
      0: return NodeEntries;
      1: return NodeEntries - 1;
      default: return $urandom_range(NodeEntries - 2, MinFill);
    endcase
  endfunction

  // Height 3 with every leaf full under level-1 nodes of the given fills
  task build_full_leaves(int unsigned tree, int unsigned fills[$]);
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = fills.size();
    env.builder.root_children_max = fills.size();
    env.builder.inner_fills = fills;
    env.build(tree, 3);
    env.builder.inner_fills.delete();
    env.builder.fill = fx_tree_builder::FillRandom;
  endtask

  // Every node of the trees answers after a latency of its own
  function void node_latencies(int unsigned trees[$], int unsigned lo, int unsigned hi);
    foreach (trees[i]) begin
      fx_tree_image img = env.builder.images[trees[i]];
      for (int level = 0; level < img.height; level++)
        foreach (img.levels[level][j]) slow_node(img.levels[level][j].id, $urandom_range(hi, lo));
    end
  endfunction

  // Lookups around the middle of a full leaf, where its split falls, and
  // around the key just posted into it
  function fx_cmd near_split(int unsigned tree, fx_node leaf, key_t added);
    int unsigned middle = leaf.keys.size() / 2;
    key_t at = leaf.keys[$urandom_range(middle + 1, middle - 1)];
    case ($urandom_range(7))
      0: return cmd(OpSearch, tree, added);
      1: return cmd(OpSearch, tree, at);
      2: return cmd(OpPred, tree, at + $urandom_range(1));
      3: return cmd(OpSucc, tree, at - $urandom_range(1));
      4: return cmd(OpPred, tree, added + $urandom_range(1));
      5: return cmd(OpSucc, tree, added);
      6: return cmd(OpCount, tree, leaf.keys[0], at);
      default: return cmd(OpCount, tree, at, last_key(leaf));
    endcase
  endfunction

  // COUNT over every key below a level-1 node
  function fx_cmd parent_count(int unsigned tree, fx_node parent);
    key_t lo, hi;
    node_range(parent, lo, hi);
    return cmd(OpCount, tree, lo, hi);
  endfunction

  // The level-1 node above a leaf
  function fx_node parent_of_leaf(fx_tree_image img, fx_node leaf);
    foreach (img.levels[1][i])
      foreach (img.levels[1][i].children[j]) if (img.levels[1][i].children[j] == leaf) return img.levels[1][i];
    return null;
  endfunction

  // A new key between a leaf's last key and its high fence (top set), or
  // between its low fence and its first key, where the gap has room
  function key_t edge_key(int unsigned tree, fx_node leaf, bit top);
    key_t lo, hi, k;
    if (top) begin
      lo = last_key(leaf) + 1;
      hi = leaf.high_inf ? '1 : leaf.high;
    end else begin
      lo = leaf.low_inf ? 0 : leaf.low;
      hi = leaf.keys[0];
    end
    if (hi > lo && !(top && last_key(leaf) == '1)) begin
      k = lo + ({$urandom, $urandom} % (hi - lo));
      if (!env.model.trees[tree].kv.exists(k) && !planned.exists(k)) begin
        planned[k] = 1;
        return k;
      end
    end
    return fresh_key(tree, leaf);
  endfunction

  // Height of a tree from the tree table
  task read_height(int unsigned tree, output int unsigned height);
    bit [31:0] info;
    env.drv.write(fx_regs::TreeSel, tree);
    env.read_reg(fx_regs::TreeInfo, info);
    height = info[3:0];
  endtask

  // Every full leaf that took a new key must have split, so a tree grows
  // by at least one node per such leaf
  task expect_splits(string round, int unsigned tree, int unsigned nodes_before, int unsigned split_leaves);
    int unsigned nodes;
    tree_nodes(tree, nodes);
    $display("%s: tree %0d went from %0d to %0d nodes, %0d full leaves took a new key", round, tree, nodes_before,
             nodes, split_leaves);
    if (nodes < nodes_before + split_leaves)
      fx_report::error($sformatf("%s: tree %0d holds %0d nodes, at least %0d expected after %0d leaf splits", round,
                                 tree, nodes, nodes_before + split_leaves, split_leaves));
  endtask
endclass

// Several height-3 trees whose leaves are all full, under level-1 nodes that
// are full, have one entry free, or have random room. Each round posts
// INSERTs of new keys into leaves picked at random over every level-1 node
// of its trees, 32 in flight from eight rings, with lookups around the split
// points. Every node answers after a random latency of its own.
class fx_test_split_storm_parents extends fx_split_test;
  localparam int unsigned Rounds = 3;
  localparam int unsigned Trees = 4;
  localparam int unsigned Inserts = 192;

  function new(fx_env env);
    super.new(env);
    min_commands = Rounds * Inserts;
  endfunction

  task body();
    int unsigned every[$];
    full_load();
    env.balance = 1;
    env.enable_rings();
    for (int round = 0; round < Rounds; round++) begin
      string name = $sformatf("split_storm_parents round %0d", round);
      int unsigned trees[$], target_tree[$], order[$];
      fx_node target_leaf[$];
      int unsigned split_leaves[int unsigned];
      env.mem.read_jitter = $urandom_range(20);
      for (int i = 0; i < Trees; i++) begin
        int unsigned t = Trees * round + i;
        int unsigned fills[$];
        repeat ($urandom_range(8, 4)) fills.push_back(parent_fill());
        build_full_leaves(t, fills);
        trees.push_back(t);
        every.push_back(t);
        split_leaves[t] = 0;
        $display("%s: tree %0d has level-1 fills %p", name, t, fills);
      end
      hand_in();
      node_latencies(trees, 4, 160);

      // Leaves of every tree in random order
      foreach (trees[i]) begin
        fx_tree_image img = env.builder.images[trees[i]];
        foreach (img.levels[0][j]) begin
          order.push_back(order.size());
          target_tree.push_back(trees[i]);
          target_leaf.push_back(img.levels[0][j]);
        end
      end
      order.shuffle();

      for (int i = 0; i < Inserts && i < order.size(); i++) begin
        int unsigned t = target_tree[order[i]];
        fx_node leaf = target_leaf[order[i]];
        fx_cmd c = insert_into(t, leaf);
        post(c);
        split_leaves[t]++;
        if ($urandom_range(1)) post(near_split(t, leaf, c.desc.key));
        // A second key for the same leaf, which may find it full or split
        if ($urandom_range(7) == 0) post(insert_into(t, leaf));
        if ($urandom_range(7) == 0) post(parent_count(t, parent_of_leaf(env.builder.images[t], leaf)));
        if ($urandom_range(15) == 0) post(cmd(OpCount, t, 0, '1));
      end
      settle_latch();
      foreach (trees[i]) expect_splits(name, trees[i], env.builder.images[trees[i]].node_count, split_leaves[trees[i]]);
      check_csns();
    end

    // Lookups over every tree once the rounds are done
    repeat (600) post(env.lookup(every[$urandom_range(every.size() - 1)]));
    settle_latch();
    check_csns();
    min_commands = pushed;
  endtask
endclass

// INSERTs into the last leaf of one level-1 node and the first leaf of the
// next, both full, so the split of the left one links its new node to a leaf
// of another parent that is splitting at the same time. Lookups across the
// boundary run during the splits, and PRED, SUCC, COUNT and SCAN across it
// once they have retired.
class fx_test_split_storm_neighbours extends fx_split_test;
  localparam int unsigned Rounds = 3;
  localparam int unsigned Trees = 5;

  typedef struct {
    int unsigned tree;
    fx_node left;
    fx_node right;
    key_t left_key;
    key_t right_key;
  } boundary_t;

  function new(fx_env env);
    super.new(env);
    min_commands = 200;
  endfunction

  task body();
    full_load();
    env.balance = 1;
    env.enable_rings();
    for (int round = 0; round < Rounds; round++) begin
      string name = $sformatf("split_storm_neighbours round %0d", round);
      int unsigned trees[$];
      int unsigned split_leaves[int unsigned];
      boundary_t bounds[$];
      env.mem.read_jitter = $urandom_range(20);
      for (int i = 0; i < Trees; i++) begin
        int unsigned t = 20 + Trees * round + i;
        int unsigned fills[$];
        repeat ($urandom_range(8, 5)) fills.push_back(parent_fill());
        build_full_leaves(t, fills);
        trees.push_back(t);
        split_leaves[t] = 0;
        $display("%s: tree %0d has level-1 fills %p", name, t, fills);
      end
      hand_in();
      node_latencies(trees, 4, 120);

      // Both sides of every boundary between level-1 nodes
      foreach (trees[i]) begin
        int unsigned t = trees[i];
        fx_tree_image img = env.builder.images[t];
        for (int p = 0; p + 1 < img.levels[1].size(); p++) begin
          fx_node left_parent = img.levels[1][p], right_parent = img.levels[1][p + 1];
          boundary_t b;
          int unsigned rings[$];
          b.tree = t;
          b.left = left_parent.children[left_parent.children.size() - 1];
          b.right = right_parent.children[0];
          if (b.left.right != b.right.id || b.left.high != b.right.low)
            $fatal(1, "%s: leaves %0d and %0d are not neighbours", name, b.left.id, b.right.id);
          b.left_key = edge_key(t, b.left, 1);
          b.right_key = edge_key(t, b.right, 0);
          distinct_rings(6, rings);
          push(rings[0], cmd(OpInsert, t, b.left_key));
          push(rings[1], cmd(OpInsert, t, b.right_key));
          split_leaves[t] += 2;
          // The leaf before the left one on some boundaries, under the same parent
          if ($urandom_range(2) == 0) begin
            push(rings[2], insert_into(t, left_parent.children[left_parent.children.size() - 2]));
            split_leaves[t]++;
          end
          push(rings[3], cmd(OpPred, t, b.right.keys[0]));
          push(rings[4], cmd(OpSucc, t, last_key(b.left)));
          push(rings[5], scan_cmd(t, b.left.keys[$urandom_range(NodeEntries - 1)],
                                  b.right.keys[$urandom_range(NodeEntries - 1)], 80));
          push(rings[2], cmd(OpCount, t, b.left.keys[0], last_key(b.right)));
          push(rings[3], cmd(OpSearch, t, b.left_key));
          push(rings[4], cmd(OpSearch, t, b.right_key));
          push(rings[5], cmd($urandom_range(1) ? OpPred : OpSucc, t, $urandom_range(1) ? b.left_key : b.right_key));
          bounds.push_back(b);
          env.cycles($urandom_range(20));
        end
      end
      settle_latch();
      foreach (trees[i]) expect_splits(name, trees[i], env.builder.images[trees[i]].node_count, split_leaves[trees[i]]);

      // Across each boundary once the splits have retired
      foreach (bounds[i]) begin
        boundary_t b = bounds[i];
        key_t fence = b.right.low;
        post(cmd(OpPred, b.tree, fence));
        post(cmd(OpPred, b.tree, b.right.keys[0]));
        post(cmd(OpPred, b.tree, b.right_key));
        post(cmd(OpSucc, b.tree, fence - 1));
        post(cmd(OpSucc, b.tree, last_key(b.left)));
        post(cmd(OpSucc, b.tree, b.left_key));
        post(cmd(OpSearch, b.tree, b.left_key));
        post(cmd(OpSearch, b.tree, b.right_key));
        post(cmd(OpCount, b.tree, b.left.keys[0], last_key(b.right)));
        post(cmd(OpCount, b.tree, fence, last_key(b.right)));
        post(scan_cmd(b.tree, b.left.keys[0], last_key(b.right), 100));
        post(scan_cmd(b.tree, b.left.keys[$urandom_range(NodeEntries - 1)], '1, $urandom_range(64, 8)));
        post(scan_cmd(b.tree, b.left_key, b.right_key, 4));
      end
      settle_latch();
      check_csns();
    end
    if (env.sb.scan_pairs_checked == 0) fx_report::error("split_storm_neighbours: no scan pair was checked");
    min_commands = pushed;
  endtask
endclass

// Splits that cascade into full level-1 nodes or split a full root, beside
// splits under level-1 nodes with room, DELETEs that borrow or merge and
// overwrites in the same trees. Tree A has height 2 and a root of 30
// children, and its DELETEs only go to leaves of 15 whose siblings hold 20
// or more, so only a borrow can follow until a split has happened, and its
// first split must split the root. Tree B has height 3, a root of 30
// level-1 nodes, some of them full over full leaves, and takes no DELETE,
// so its first cascade must split the root. Trees C and D have height 3 and
// level-1 nodes of every fill, down to 15, over leaves of every fill.
class fx_test_split_storm_cascade extends fx_split_test;
  localparam int unsigned Rounds = 2;

  function new(fx_env env);
    super.new(env);
    min_commands = 1000;
  endfunction

  // A leaf fill that is full, 15 or between
  function int unsigned mixed_leaf();
    case ($urandom_range(4))
      0, 1: return NodeEntries;
      2: return MinFill;
      default: return $urandom_range(NodeEntries - 1, MinFill + 1);
    endcase
  endfunction

  // Leaf fills where a leaf of 15 only sits between leaves of 20 to 27,
  // which take no DELETE and cannot split, so it can only borrow
  function void borrow_only_fills(int unsigned leaves, ref int unsigned fills[$]);
    fills.delete();
    for (int i = 0; i < leaves; i++) begin
      int unsigned left_fill = (i > 0) ? fills[i - 1] : 20;
      int unsigned pick = $urandom_range(3);
      if (left_fill == MinFill || (left_fill == NodeEntries && pick == 0))
        fills.push_back($urandom_range(27, 20));
      else if (pick == 0) fills.push_back(MinFill);
      else if (pick == 1) fills.push_back($urandom_range(27, 20));
      else fills.push_back(NodeEntries);
    end
  endfunction

  task build_round(int unsigned base);
    int unsigned leaves[$], inner[$];
    env.builder.dense_ids = 1;

    // Tree A
    borrow_only_fills(NodeEntries, leaves);
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = NodeEntries;
    env.builder.root_children_max = NodeEntries;
    env.builder.leaf_fills = leaves;
    env.build(base, 2);

    // Tree B: full level-1 nodes over full leaves, the others at 16 to 18
    inner.delete();
    leaves.delete();
    for (int i = 0; i < NodeEntries; i++) begin
      bit full = (i % 6 == 1);
      inner.push_back(full ? NodeEntries : $urandom_range(18, MinFill + 1));
      repeat (inner[i]) leaves.push_back(full ? NodeEntries : $urandom_range(NodeEntries, 20));
    end
    env.builder.inner_fills = inner;
    env.builder.leaf_fills = leaves;
    env.build(base + 1, 3);

    // Trees C and D
    for (int t = base + 2; t < base + 4; t++) begin
      int unsigned parents = $urandom_range(5, 3);
      inner.delete();
      leaves.delete();
      for (int i = 0; i < parents; i++) begin
        case ($urandom_range(3))
          0: inner.push_back(NodeEntries);
          1: inner.push_back(MinFill);
          2: inner.push_back(NodeEntries - 1);
          default: inner.push_back($urandom_range(NodeEntries - 2, MinFill + 1));
        endcase
        repeat (inner[i]) leaves.push_back(mixed_leaf());
      end
      env.builder.root_children_min = parents;
      env.builder.root_children_max = parents;
      env.builder.inner_fills = inner;
      env.builder.leaf_fills = leaves;
      env.build(t, 3);
    end
    env.builder.inner_fills.delete();
    env.builder.leaf_fills.delete();
    env.builder.fill = fx_tree_builder::FillRandom;
  endtask

  // Siblings of a leaf under its own parent
  function void siblings(fx_tree_image img, fx_node leaf, ref fx_node found[$]);
    fx_node parent = parent_of_leaf(img, leaf);
    found.delete();
    foreach (parent.children[i])
      if (parent.children[i] == leaf) begin
        if (i > 0) found.push_back(parent.children[i - 1]);
        if (i + 1 < parent.children.size()) found.push_back(parent.children[i + 1]);
      end
  endfunction

  // A leaf of 15 whose siblings under its parent all hold 20 to 27
  function bit borrow_only(fx_tree_image img, fx_node leaf);
    fx_node beside[$];
    siblings(img, leaf, beside);
    foreach (beside[k]) if (beside[k].keys.size() < 20 || beside[k].keys.size() > 27) return 0;
    return leaf.keys.size() == MinFill;
  endfunction

  // An INSERT of a new key into a full leaf and a lookup around its split
  function void split_burst(ref fx_cmd burst[$], input int unsigned tree, input fx_node leaf);
    fx_cmd c = insert_into(tree, leaf);
    burst.push_back(c);
    burst.push_back(near_split(tree, leaf, c.desc.key));
  endfunction

  task body();
    full_load();
    env.balance = 1;
    env.enable_rings();
    for (int round = 0; round < Rounds; round++) begin
      string name = $sformatf("split_storm_cascade round %0d", round);
      int unsigned base = 40 + 4 * round;
      int unsigned trees[$] = '{base, base + 1, base + 2, base + 3};
      int unsigned heights[$];
      fx_cmd burst[$];
      int unsigned splits_a = 0, borrows_a = 0, cascades_b = 0;
      env.mem.read_jitter = $urandom_range(20);
      build_round(base);
      hand_in();
      node_latencies(trees, 4, 120);
      foreach (trees[i]) begin
        fx_tree_image img = env.builder.images[trees[i]];
        $display("%s: tree %0d height %0d, %0d level-1 nodes, %0d leaves, %0d keys", name, trees[i], img.height,
                 (img.height > 2) ? img.levels[1].size() : 1, img.levels[0].size(),
                 env.model.trees[trees[i]].size());
        heights.push_back(img.height);
      end

      foreach (trees[i]) begin
        int unsigned t = trees[i];
        fx_tree_image img = env.builder.images[t];
        foreach (img.levels[0][j]) begin
          fx_node leaf = img.levels[0][j];
          int unsigned fill = leaf.keys.size();
          if (fill == NodeEntries && $urandom_range(2) == 0) begin
            split_burst(burst, t, leaf);
            if (i == 0) splits_a++;
            if (i == 1 && parent_of_leaf(img, leaf).keys.size() == NodeEntries) cascades_b++;
          end else if (fill == MinFill && i != 1 && $urandom_range(1)) begin
            if (i != 0 || borrow_only(img, leaf)) begin
              burst.push_back(cmd(OpDelete, t, leaf.keys[$urandom_range(fill - 1)]));
              if (i == 0) borrows_a++;
            end
          end else if (fill < NodeEntries - 2 && $urandom_range(3) == 0) begin
            burst.push_back(insert_into(t, leaf));
          end
          if ($urandom_range(5) == 0) burst.push_back(overwrite_in(t, leaf));
          if ($urandom_range(7) == 0) burst.push_back(probe(t, leaf, leaf.keys[$urandom_range(fill - 1)]));
        end
      end

      // Tree A must split and borrow, and tree B must cascade, at least once
      foreach (env.builder.images[base].levels[0][j]) begin
        fx_node leaf = env.builder.images[base].levels[0][j];
        if (splits_a == 0 && leaf.keys.size() == NodeEntries) begin
          split_burst(burst, base, leaf);
          splits_a++;
        end
        if (borrows_a == 0 && leaf.keys.size() == MinFill && borrow_only(env.builder.images[base], leaf)) begin
          burst.push_back(cmd(OpDelete, base, leaf.keys[$urandom_range(MinFill - 1)]));
          borrows_a++;
        end
      end
      foreach (env.builder.images[base + 1].levels[1][p]) begin
        fx_node parent = env.builder.images[base + 1].levels[1][p];
        if (cascades_b == 0 && parent.keys.size() == NodeEntries) begin
          split_burst(burst, base + 1, parent.children[$urandom_range(NodeEntries - 1)]);
          cascades_b++;
        end
      end
      if (splits_a == 0 || borrows_a == 0 || cascades_b == 0)
        $fatal(1, "%s: tree A has %0d splits and %0d borrows, tree B %0d cascades", name, splits_a, borrows_a,
               cascades_b);
      burst.shuffle();
      foreach (burst[i]) post(burst[i]);
      $display("%s: %0d commands, %0d INSERTs under full level-1 nodes of tree B, %0d DELETEs that borrow in tree A",
               name, burst.size(), cascades_b, borrows_a);
      settle_latch();

      // Tree A's and tree B's roots split
      foreach (trees[i]) begin
        int unsigned height;
        read_height(trees[i], height);
        $display("%s: tree %0d height %0d after the burst", name, trees[i], height);
        if (i < 2 && height != heights[i] + 1)
          fx_report::error($sformatf("%s: tree %0d height %0d, expected %0d after its full root split", name,
                                     trees[i], height, heights[i] + 1));
      end
      check_csns();

      // A second wave of inserts, deletes and lookups on the changed trees
      repeat (500) post(mixed(trees[$urandom_range(trees.size() - 1)], 35, 45));
      settle_latch();
      check_csns();
    end
    min_commands = pushed;
  endtask
endclass

// The trees and burst of split_storm_parents on a pool that only just holds
// the splits, with the model following every split in exact-pool mode.
// Every INSERT goes to its own full leaf. A level-1 node with r free
// entries takes at most r + 1 of them, so only its last one in retirement
// order cascades, and no root fills. The node needs are then known in any
// retirement order: one per INSERT plus one per cascade. The first burst
// starts with AVAILABLE at its need plus 5, so every INSERT completes OK and
// 5 nodes are left. The second, on other level-1 nodes, starts from 1 to 8
// nodes short of its need, so it runs out. The model decides every OK and
// NO_SPACE in an order that keeps ring order and each tree's CSN order.
class fx_test_split_storm_short_pool extends fx_split_test;
  localparam int unsigned Trees = 12;
  localparam int unsigned Spare = 5;

  int unsigned plan_tree[2][$];
  fx_node plan_leaf[2][$];
  int unsigned need[2];

  function new(fx_env env);
    super.new(env);
    min_commands = 100;
  endfunction

  // Leaves of each level-1 node for one burst or the other
  function void plan();
    for (int t = 0; t < Trees; t++) begin
      fx_tree_image img = env.builder.images[t];
      foreach (img.levels[1][p]) begin
        fx_node parent = img.levels[1][p];
        fx_node leaves[$] = parent.children;
        int unsigned room = NodeEntries - parent.keys.size();
        int unsigned most = (room + 1 < 6) ? room + 1 : 6;
        int unsigned take = $urandom_range(most, 1);
        int unsigned burst = $urandom_range(1);
        leaves.shuffle();
        for (int i = 0; i < take; i++) begin
          plan_tree[burst].push_back(t);
          plan_leaf[burst].push_back(leaves[i]);
        end
        need[burst] += take + (take == room + 1);
      end
    end
  endfunction

  task burst(int unsigned number, string name);
    int unsigned order[$];
    for (int i = 0; i < plan_tree[number].size(); i++) order.push_back(i);
    order.shuffle();
    mark();
    foreach (order[i]) begin
      int unsigned t = plan_tree[number][order[i]];
      fx_node leaf = plan_leaf[number][order[i]];
      fx_cmd c = insert_into(t, leaf);
      int n = env.model.insert_need(t, c.desc.key);
      if (n < 1 || n > 2) $fatal(1, "%s: INSERT into leaf %0d of tree %0d needs %0d nodes", name, leaf.id, t, n);
      post(c);
      if ($urandom_range(1)) post(near_split(t, leaf, c.desc.key));
      if ($urandom_range(7) == 0) post(parent_count(t, parent_of_leaf(env.builder.images[t], leaf)));
    end
    settle_latch();
    check_counts(name, OpInsert);
    expect_exact(name);
    expect_free($sformatf("%s end", name));
    check_csns();
  endtask

  task body();
    int unsigned trees[$];
    int unsigned short_by = $urandom_range(8, 1);
    bit [7:0] fail_pair = fx_scoreboard::pair_of(OpInsert, StatusNoSpace);
    bit [7:0] ok_pair = fx_scoreboard::pair_of(OpInsert, StatusOk);
    longint unsigned ok;
    full_load();
    env.mem.read_jitter = 0;
    for (int t = 0; t < Trees; t++) begin
      int unsigned fills[$];
      repeat ($urandom_range(7, 4)) fills.push_back(parent_fill());
      build_full_leaves(t, fills);
      trees.push_back(t);
      $display("split_storm_short_pool: tree %0d has level-1 fills %p", t, fills);
    end
    hand_in();
    node_latencies(trees, 10, 200);
    do begin
      plan_tree[0].delete();
      plan_tree[1].delete();
      plan_leaf[0].delete();
      plan_leaf[1].delete();
      need = '{0, 0};
      plan();
    end while (need[1] < short_by + Spare + 1 || need[0] < 2 * Spare);
    $display("split_storm_short_pool: %0d INSERTs needing %0d nodes, then %0d needing %0d on a pool %0d short",
             plan_tree[0].size(), need[0], plan_tree[1].size(), need[1], short_by);
    model_follows(trees);
    env.balance = 1;
    env.enable_rings();

    start_pool(need[0] + Spare);
    burst(0, "split_storm_short_pool first burst");
    ok = since_mark(env.sb.expected_pairs, expected_mark, ok_pair);
    if (ok != plan_tree[0].size() || env.model.free_nodes != Spare)
      fx_report::error($sformatf("first burst: the serial order gives %0d OK and %0d nodes left, the plan %0d and %0d",
                                 ok, env.model.free_nodes, plan_tree[0].size(), Spare));

    grow_pool(need[1] - short_by - Spare);
    burst(1, "split_storm_short_pool second burst");
    if (since_mark(env.sb.expected_pairs, expected_mark, fail_pair) == 0)
      fx_report::error("second burst: the serial order ran out of no INSERT, so the case is not the one meant");
    min_commands = pushed;
  endtask
endclass
