// Scans, set operations, node reclaim and structure changes

class fx_update_test extends fx_test;
  function new(fx_env env);
    super.new(env);
  endfunction

  function fx_cmd insert_new(int unsigned tree);
    fx_cmd c = cmd(OpInsert, tree, {$urandom, $urandom});
    return c;
  endfunction

  function fx_cmd delete_existing(int unsigned tree);
    int unsigned n = env.key_list[tree].size();
    return cmd(OpDelete, tree, n ? env.key_list[tree][$urandom_range(n - 1)] : {$urandom, $urandom});
  endfunction

  function fx_cmd mixed(int unsigned tree, int unsigned insert_pct, int unsigned delete_pct);
    int unsigned pick = $urandom_range(99);
    if (pick < insert_pct) return ($urandom_range(3) == 0) ? cmd(OpInsert, tree, env.pick_key(tree)) : insert_new(tree);
    if (pick < insert_pct + delete_pct) return delete_existing(tree);
    return env.lookup(tree);
  endfunction

  function void post_any(fx_cmd c, bit [7:0] mask = 8'hff);
    int unsigned ring;
    do ring = $urandom_range(NumRings - 1); while (!mask[ring]);
    env.agents[ring].push(c);
  endfunction

  task settle();
    env.drain();
    env.refresh_keys();
    env.check_trees();
  endtask

  endclass

// SCAN and set operations mixed with updates and lookups
class fx_test_scan_set_random extends fx_update_test;
  int unsigned inputs[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
  int unsigned outs[$];
  int unsigned next_out = 20;

  function new(fx_env env);
    super.new(env);
    min_commands = 4500;
  endfunction

  function int unsigned fresh_out();
    int unsigned t = next_out;
    if (next_out < NumTrees - 1) next_out++;
    outs.push_back(t);
    return t;
  endfunction

  function void set_op(bit [7:0] opcode, int unsigned a, int unsigned b);
    post_any(set_cmd(opcode, a, b, fresh_out()));
  endfunction

  task body();
    bit [7:0] ops[3] = '{OpUnion, OpIntersect, OpDifference};
    int unsigned every[$];
    env.builder.root_children_max = 4;
    env.build(1, 0);
    env.builder.root_leaf_fill = 10;
    env.build(2, 1);
    env.builder.keys = fx_tree_builder::KeysDense;
    env.build(3, 3);
    env.build(4, 2);
    env.builder.keys = fx_tree_builder::KeysSparse;
    env.build(5, 2);
    env.builder.root_leaf_fill = 30;
    env.build(6, 1);
    env.build(7, 0);
    env.build(8, 0);
    env.hand_in_built();
    env.enable_rings();

    // Tree 7 nests inside tree 3, tree 8 takes keys of trees 2 and 4
    for (int i = 0; i < 360; i++) begin
      key_t k = env.key_list[3][$urandom_range(env.key_list[3].size() - 1)];
      env.agents[i % 8].push(cmd(OpInsert, 7, (i % 6 == 5) ? k + 1 : k));
    end
    for (int i = 0; i < env.key_list[2].size(); i += 2) env.agents[0].push(cmd(OpInsert, 8, env.key_list[2][i]));
    for (int i = 0; i < 40 && i < env.key_list[4].size(); i++) env.agents[1].push(cmd(OpInsert, 8, env.key_list[4][i]));
    settle();

    // Directed forms: identical, empty, disjoint and nested inputs, one leaf and three levels
    foreach (ops[i]) begin
      set_op(ops[i], 3, 3);
      set_op(ops[i], 1, 3);
      set_op(ops[i], 3, 1);
      set_op(ops[i], 1, 1);
      set_op(ops[i], 3, 4);
      set_op(ops[i], 3, 7);
      set_op(ops[i], 7, 3);
    end
    set_op(OpIntersect, 2, 8);
    set_op(OpUnion, 6, 6);
    set_op(OpUnion, 2, 8);
    settle();
    post_any(set_cmd(OpUnion, 3, 4, outs[0]));
    post_any(set_cmd(OpDifference, 2, 5, outs[4]));
    foreach (env.trees_in_use[i]) repeat (4) post_any(random_scan(env.trees_in_use[i]));
    settle();

    for (int phase = 0; phase < 5; phase++) begin
      env.mem.set_backpressure(phase % 2 ? $urandom_range(100, 50) : 100);
      env.mem.read_jitter = $urandom_range(20);
      every = env.trees_in_use;
      repeat (800) begin
        int unsigned pick = $urandom_range(99);
        int unsigned t = every[$urandom_range(every.size() - 1)];
        if (pick < 25) post_any(env.lookup(t));
        else if (pick < 45) post_any(mixed(t, 50, 50));
        else if (pick < 75) post_any(random_scan(t));
        else if (pick < 85 && phase >= 1) begin
          // A scan whose output writes fail from some pair on
          fx_cmd c = random_scan(t);
          bit [47:0] lo = (c.desc.out_addr + 16 * $urandom_range(8)) & ~48'h1f;
          bit [47:0] hi = c.desc.out_addr + c.scan_span + 32;
          env.mem.add_error(lo, hi, fx_axi_mem::KindScanOut);
          env.sb.bad_scan_lo.push_back(lo);
          env.sb.bad_scan_hi.push_back(hi);
          post_any(c);
        end else begin
          int unsigned a = every[$urandom_range(every.size() - 1)];
          int unsigned b = every[$urandom_range(every.size() - 1)];
          int unsigned out = ($urandom_range(3) == 0) ? outs[$urandom_range(outs.size() - 1)] : fresh_out();
          if (out == a || out == b) out = fresh_out();
          post_any(set_cmd(ops[$urandom_range(2)], a, b, out));
        end
      end
      settle();
      $display("phase %0d: %0d done, %0d output trees, %0d scan pairs checked", phase, env.completed(),
               outs.size(), env.sb.scan_pairs_checked);
    end

    foreach (outs[i]) begin
      bit [31:0] info;
      env.drv.write(fx_regs::TreeSel, outs[i]);
      env.read_reg(fx_regs::TreeInfo, info);
      if (i < 3 || info[3:0] >= 3)
        $display("output tree %0d: %0d keys, height %0d", outs[i], env.model.trees[outs[i]].size(), info[3:0]);
    end
    if (env.sb.status_count[StatusOutputNotEmpty] == 0) fx_report::error("no set operation met a non-empty output");
    if (env.sb.mem_errors_expected == 0) fx_report::error("no scan output write error was reached");
    if (env.sb.scan_pairs_checked == 0) fx_report::error("no scan pair was checked");
  endtask
endclass

// Long insert and delete runs on a small pool, with the free stack spilling and refilling
class fx_test_reclaim_long extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 12000;
  endfunction

  task body();
    int unsigned trees[2] = '{10, 11};
    key_t universe[2][$];
    bit present[2][key_t];
    longint unsigned need = 16;
    env.builder.dense_ids = 1;
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 5;
    env.build(10, 3);
    env.builder.root_children_min = 3;
    env.builder.root_children_max = 8;
    env.build(11, 2);
    foreach (trees[i]) begin
      for (int j = 0; j < env.key_list[trees[i]].size(); j++) begin
        universe[i].push_back(env.key_list[trees[i]][j]);
        present[i][env.key_list[trees[i]][j]] = 1;
      end
      repeat (universe[i].size() / 5) universe[i].push_back({$urandom, $urandom});
      need += fx_ref_model::max_nodes(universe[i].size());
    end
    env.hand_in_built();
    env.set_pool_size(need);
    env.balance = 1;
    $display("pool of %0d nodes, %0d used by the trees, key universes %0d and %0d", need, env.builder.bump,
             universe[0].size(), universe[1].size());
    env.enable_rings();
    env.check_trees();

    for (int phase = 0; phase < 8; phase++) begin
      bit shrink = (phase % 2 == 0);
      for (int block = 0; block < 3; block++) begin
        repeat (500) begin
          int unsigned i = $urandom_range(1);
          int unsigned pick = $urandom_range(99);
          key_t k = universe[i][$urandom_range(universe[i].size() - 1)];
          if (pick < 10) post_any(env.lookup(trees[i]));
          else if ((pick < 85) == shrink) begin
            post_any(cmd(OpDelete, trees[i], k));
            present[i].delete(k);
          end else begin
            post_any(cmd(OpInsert, trees[i], k));
            present[i][k] = 1;
          end
        end
        settle();
      end
      $display("phase %0d: %0d done, keys %0d and %0d", phase, env.completed(), env.model.trees[10].size(),
               env.model.trees[11].size());
    end
    if (env.mem.free_list_reads == 0) fx_report::error("the free stack was never refilled");
    if (env.mem.free_list_writes == 0) fx_report::error("the free stack never spilled");
  endtask
endclass

// Root splits while lookups from other rings walk the old root
class fx_test_root_split_race extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1800;
  endfunction

  task body();
    longint unsigned pushed = 0;
    for (int t = 0; t < 16; t++) begin
      env.builder.fill = fx_tree_builder::FillMax;
      env.builder.root_leaf_fill = 30;
      env.builder.root_children_min = 30;
      env.builder.root_children_max = 30;
      env.builder.keys = (t % 4 == 0) ? fx_tree_builder::KeysDense : fx_tree_builder::KeysSparse;
      env.build(t, (t % 2) ? 2 : 1);
    end
    env.hand_in_built();
    env.enable_rings();
    for (int round = 0; round < 2; round++) begin
      env.mem.read_jitter = round ? 30 : 3;
      for (int t = 0; t < 16; t++) begin
        for (int r = 1; r < 8; r++) repeat ($urandom_range(8, 2)) begin
          env.agents[r].push(env.lookup(t));
          pushed++;
        end
        env.agents[0].push(insert_new(t));
        env.agents[0].push(env.lookup(t, OpCount));
        for (int r = 1; r < 8; r++) repeat ($urandom_range(6, 1)) begin
          env.agents[r].push(env.lookup(t));
          pushed++;
        end
        pushed += 2;
        env.cycles($urandom_range(150));
      end
      settle();
      // Fill the new roots again for the second round
      for (int t = 0; t < 16; t++) repeat (40) begin
        env.agents[t % 8].push(insert_new(t));
        pushed++;
      end
      settle();
    end
    min_commands = pushed;
  endtask
endclass

// Trees deleted down to empty, then probed with every lookup
class fx_test_collapse_probe extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  task probe(int unsigned t, key_t k);
    bit [7:0] kinds[7] = '{OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount, OpScan};
    foreach (kinds[i]) begin
      fx_cmd c = (kinds[i] == OpScan) ? scan_cmd(t, 0, '1, 8) : cmd(kinds[i], t, k, '1);
      if (kinds[i] == OpCount && $urandom_range(1)) c.desc.key = 0;
      post_any(c);
    end
  endtask

  task body();
    int unsigned trees[6] = '{0, 1, 2, 3, 4, 5};
    key_t old[6][$];
    env.builder.root_children_max = 2;
    env.builder.fill = fx_tree_builder::FillMin;
    env.build(0, 2);
    env.build(1, 3);
    env.builder.root_leaf_fill = 1;
    env.build(2, 1);
    env.builder.root_leaf_fill = 17;
    env.build(3, 1);
    env.builder.keys = fx_tree_builder::KeysEdges;
    env.build(4, 2);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_max = 5;
    env.build(5, 2);
    env.hand_in_built();
    env.enable_rings();

    foreach (trees[i]) begin
      old[i] = env.key_list[i];
      old[i].shuffle();
      for (int j = 0; j < old[i].size(); j++) begin
        env.agents[j % 4].push(cmd(OpDelete, i, old[i][j]));
        if (j + 8 > old[i].size()) probe(i, old[i][j]);
      end
    end
    settle();
    foreach (trees[i]) begin
      env.drv.write(fx_regs::TreeSel, i);
      env.expect_reg(fx_regs::TreeInfo, 0, 32'hf, $sformatf("height of emptied tree %0d", i));
      env.expect_reg(fx_regs::TreeRoot, NodeNone, '1, $sformatf("root of emptied tree %0d", i));
      repeat (12) probe(i, old[i][$urandom_range(old[i].size() - 1)]);
      probe(i, 0);
      probe(i, '1);
    end
    settle();

    // One key back, then the probes again
    foreach (trees[i]) begin
      env.agents[i % 8].push(cmd(OpInsert, i, old[i][0]));
      repeat (6) probe(i, old[i][$urandom_range(old[i].size() - 1)]);
    end
    settle();
  endtask
endclass

// A cascade that runs out of free nodes fails NO_SPACE, a shallow insert still works
class fx_test_no_space extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 250;
  endfunction

  task body();
    fx_tree_image img;
    key_t full_key, partial_keys[$];
    bit found_full = 0;
    int split_need;
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillAlternate;
    env.builder.root_children_min = 30;
    env.builder.root_children_max = 30;
    env.build(0, 2);
    env.build(1, 0);
    env.build(2, 0);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 4;
    env.build(3, 2);
    env.hand_in_built();
    img = env.builder.images[0];
    env.model.shapes[0] = img;

    // A key whose leaf and root are full, and keys of leaves with room
    for (int i = 0; i < img.levels[0].size(); i++) begin
      fx_node leaf = img.levels[0][i];
      key_t k = leaf.keys[0] + 1;
      if (env.model.trees[0].kv.exists(k)) continue;
      if (leaf.keys.size() == NodeEntries && !found_full) begin
        full_key = k;
        found_full = 1;
      end else if (leaf.keys.size() < NodeEntries - 2) begin
        partial_keys.push_back(k);
      end
    end
    split_need = env.model.insert_need(0, full_key);
    if (!found_full || split_need != 3) $fatal(1, "no_space: the built tree has no full path of height 2");

    // Two free nodes against a need of three
    env.set_pool_size(env.builder.bump + 2);
    env.model.free_nodes = 2;
    env.balance = 1;
    env.enable_rings();
    env.check_trees();

    env.agents[0].push(cmd(OpInsert, 0, full_key));
    env.agents[0].push(cmd(OpSearch, 0, full_key));
    for (int i = 0; i < 4 && i < partial_keys.size(); i++) begin
      env.agents[0].push(cmd(OpInsert, 0, partial_keys[i]));
      env.agents[0].push(cmd(OpInsert, 0, full_key));
    end
    env.agents[0].push(cmd(OpCount, 0, 0, '1));
    repeat (200) post_any(env.lookup($urandom_range(1) ? 0 : 3), 8'hfe);
    settle();
    if (env.sb.status_count[StatusNoSpace] == 0) fx_report::error("no INSERT completed NO_SPACE");

    // The union needs more than the two free nodes
    env.agents[1].push(set_cmd(OpUnion, 0, 1, 2));
    env.agents[1].push(cmd(OpMin, 2, 0));
    settle();

    // Room again: the same commands go through
    env.set_pool_size(env.pool_size + 400);
    env.model.free_nodes = -1;
    env.model.shapes[0] = null;
    env.agents[0].push(cmd(OpInsert, 0, full_key));
    env.agents[1].push(set_cmd(OpUnion, 0, 3, 2));
    repeat (60) post_any(env.lookup(0), 8'hfc);
    settle();
    env.drv.write(fx_regs::TreeSel, 0);
    // A need of one node more than the height is a new root
    env.expect_reg(fx_regs::TreeInfo, img.height + (split_need > img.height), 32'hf, "height after the root split");
  endtask
endclass

// Deletes down to empty and inserts back up through several heights
class fx_test_shrink_grow extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 3000;
  endfunction

  task body();
    bit heights[int unsigned];
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_max = 2;
    env.build(0, 3);
    env.hand_in_built();
    env.balance = 1;
    env.enable_rings();
    for (int cycle = 0; cycle < 2; cycle++) begin
      key_t doomed[$] = env.key_list[0];
      doomed.shuffle();
      foreach (doomed[i]) begin
        post_any(cmd(OpDelete, 0, doomed[i]));
        if (i % 4 == 0) post_any(env.lookup(0));
        if (i % 150 == 149 || i + 20 == doomed.size() || i + 1 == doomed.size()) begin
          bit [31:0] info;
          settle();
          env.drv.write(fx_regs::TreeSel, 0);
          env.read_reg(fx_regs::TreeInfo, info);
          heights[info[3:0]] = 1;
        end
      end
      for (int i = 0; i < 1100; i++) begin
        post_any(($urandom_range(9) == 0) ? env.lookup(0) : insert_new(0));
        if (i % 200 == 199 || i == 19) begin
          bit [31:0] info;
          settle();
          env.drv.write(fx_regs::TreeSel, 0);
          env.read_reg(fx_regs::TreeInfo, info);
          heights[info[3:0]] = 1;
        end
      end
      settle();
      $display("cycle %0d: %0d keys, %0d done", cycle, env.model.trees[0].size(), env.completed());
    end
    foreach (heights[h]) $display("height %0d seen", h);
    if (!heights.exists(0) || !heights.exists(1) || !heights.exists(2) || !heights.exists(3))
      fx_report::error("the tree did not pass through heights 0 to 3");
  endtask
endclass

// Borrows and merges while other rings insert into the sibling
class fx_test_sibling_race extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 2000;
  endfunction

  task body();
    longint unsigned pushed = 0;
    env.enable_rings();
    for (int batch = 0; batch < 4; batch++) begin
      for (int t = 0; t < 16; t++) begin
        env.builder.fill = (t % 3 == 0) ? fx_tree_builder::FillRandom : fx_tree_builder::FillMin;
        env.builder.root_children_min = 3;
        env.builder.root_children_max = 6;
        env.build(t, (t % 5 == 4) ? 3 : 2);
      end
      env.hand_in_built();
      for (int t = 0; t < 16; t++) begin
        fx_tree_image img = env.builder.images[t];
        int unsigned n = img.levels[0].size();
        int unsigned i = $urandom_range(n - 2, 1);
        fx_node leaf = img.levels[0][i], left = img.levels[0][i - 1], right = img.levels[0][i + 1];
        env.agents[0].push(cmd(OpDelete, t, leaf.keys[$urandom_range(leaf.keys.size() - 1)]));
        env.agents[1].push(cmd(OpInsert, t, left.keys[0] + 1));
        env.agents[2].push(cmd(OpInsert, t, right.keys[right.keys.size() - 1] + 1));
        env.agents[3].push(cmd(OpDelete, t, right.keys[$urandom_range(right.keys.size() - 1)]));
        env.agents[4].push(cmd(OpInsert, t, left.keys[left.keys.size() - 1] + 1));
        env.agents[5].push(cmd(OpDelete, t, left.keys[$urandom_range(left.keys.size() - 1)]));
        for (int r = 6; r < 8; r++) repeat (4) env.agents[r].push(cmd(OpCount, t, left.keys[0], right.keys[0]));
        repeat (6) post_any(env.lookup(t));
        pushed += 20;
        env.cycles($urandom_range(60));
      end
      env.drain();
      // A second wave on the changed trees
      for (int t = 0; t < 16; t++) repeat (12) begin
        post_any(mixed(t, 30, 50));
        pushed++;
      end
      settle();
    end
    min_commands = pushed;
  endtask
endclass

// The last key of a root leaf deleted while other rings insert
class fx_test_last_key_race extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  task body();
    longint unsigned pushed = 0;
    env.enable_rings();
    for (int batch = 0; batch < 5; batch++) begin
      env.builder.root_leaf_fill = 1;
      for (int t = 0; t < 16; t++) env.build(t, 1);
      env.hand_in_built();
      env.mem.read_jitter = batch * 8;
      for (int t = 0; t < 16; t++) begin
        key_t last = env.key_list[t][0];
        key_t added[$];
        env.agents[0].push(cmd(OpDelete, t, last));
        for (int r = 1; r < 8; r++) repeat ($urandom_range(2, 1)) begin
          fx_cmd c = insert_new(t);
          added.push_back(c.desc.key);
          env.agents[r].push(c);
          pushed++;
        end
        env.agents[0].push(cmd(OpSearch, t, last));
        env.agents[0].push(cmd(OpCount, t, 0, '1));
        env.agents[0].push(cmd(OpMin, t, 0));
        foreach (added[i]) post_any(cmd(OpSearch, t, added[i]));
        pushed += 4 + added.size();
        env.cycles($urandom_range(100));
      end
      settle();
    end
    min_commands = pushed;
  endtask
endclass

// Many merges at once on a minimum-fill tree, then a long delete-heavy run
class fx_test_merge_storm extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 3000;
  endfunction

  task body();
    fx_tree_image img;
    longint unsigned pushed = 0;
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 3;
    env.builder.root_children_max = 3;
    env.build(0, 3);
    env.builder.root_children_min = 30;
    env.builder.root_children_max = 30;
    env.build(1, 2);
    env.hand_in_built();
    env.balance = 1;
    foreach (env.agents[r]) env.agents[r].max_batch = 16;
    env.enable_rings();

    // 32 deletes, one per leaf, posted before any doorbell
    for (int t = 0; t < 2; t++) begin
      int unsigned leaves[$];
      img = env.builder.images[t];
      for (int i = 0; i < img.levels[0].size(); i++) leaves.push_back(i);
      leaves.shuffle();
      for (int i = 0; i < 32 && i < leaves.size(); i++) begin
        fx_node leaf = img.levels[0][leaves[i]];
        env.agents[i % 8].to_post.push_back(cmd(OpDelete, t, leaf.keys[$urandom_range(MinFill - 1)]));
        env.agents[i % 8].to_post[$].ring = i % 8;
        pushed++;
      end
      settle();
    end

    for (int block = 0; block < 6; block++) begin
      repeat (500) begin
        post_any(mixed($urandom_range(1), 10, 75));
        pushed++;
      end
      settle();
      $display("block %0d: keys %0d and %0d", block, env.model.trees[0].size(), env.model.trees[1].size());
    end
    min_commands = pushed;
  endtask
endclass

// Set operations that take ids freed by merges, with the node cache under pressure
class fx_test_reuse_after_merge extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 3000;
  endfunction

  task body();
    longint unsigned pushed = 0;
    int unsigned reused = 0;
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 3;
    env.builder.root_children_max = 3;
    env.build(1, 3);
    env.build(3, 0);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 6;
    env.builder.root_children_max = 6;
    env.build(2, 4);
    $display("tree 2: %0d nodes for cache pressure", env.builder.images[2].node_count);
    env.hand_in_built();
    env.set_pool_size(env.builder.bump + 12);
    env.model.tight = 1;
    env.balance = 1;
    env.enable_rings();

    for (int round = 0; round < 3; round++) begin
      bit [31:0] bump_before, bump_after;
      int unsigned out_a = 10 + 2 * round, out_b = 11 + 2 * round;
      key_t doomed[$] = env.key_list[1];
      doomed.shuffle();
      for (int i = 0; i < doomed.size() * 2 / 5; i++) begin
        post_any(cmd(OpDelete, 1, doomed[i]));
        post_any(env.lookup(2));
        pushed += 2;
      end
      settle();
      env.read_reg(fx_regs::Bump, bump_before);
      post_any(set_cmd(OpUnion, 1, 3, out_a));
      post_any(set_cmd(OpIntersect, 1, 1, out_b));
      repeat (300) post_any(env.lookup(2));
      pushed += 302;
      settle();
      env.read_reg(fx_regs::Bump, bump_after);
      for (int i = 0; i < 2; i++) begin
        int unsigned out = i ? out_b : out_a;
        longint unsigned least = fx_ref_model::min_nodes(env.model.trees[out].size());
        $display("round %0d: tree %0d holds %0d keys, BUMP %0d to %0d", round, out,
                 env.model.trees[out].size(), bump_before, bump_after);
        if (least > bump_after - bump_before) reused++;
      end

      // Free the outputs again
      for (int i = 0; i < 2; i++) begin
        int unsigned out = i ? out_b : out_a;
        for (int j = 0; j < env.key_list[out].size(); j++) begin
          post_any(cmd(OpDelete, out, env.key_list[out][j]));
          pushed++;
        end
      end
      settle();
    end
    if (reused == 0) fx_report::error("no set operation output used a freed node id");
    min_commands = pushed;
  endtask
endclass

// Pool exhaustion and recovery across the free stack's spill and refill points
class fx_test_stack_thresholds extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 5000;
  endfunction

  // New keys that fit however the tree is shaped
  function int unsigned room();
    longint unsigned n = 0;
    while (fx_ref_model::max_nodes(env.model.trees[0].size() + n + 15) + 2 <= env.pool_size) n += 15;
    return n;
  endfunction

  task run_inserts(int unsigned n, bit tight);
    env.model.tight = tight;
    repeat (n) post_any(($urandom_range(9) == 0) ? env.lookup(0) : insert_new(0));
    settle();
    env.model.tight = 0;
  endtask

  task body();
    longint unsigned no_space_before;
    bit [31:0] depth;
    env.builder.dense_ids = 1;
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 4;
    env.build(0, 3);
    env.hand_in_built();
    env.set_pool_size(env.builder.bump + 40);
    env.balance = 1;
    env.enable_rings();

    for (int round = 0; round < 2; round++) begin
      no_space_before = env.sb.status_count[StatusNoSpace];
      run_inserts(1500, 1);
      if (env.sb.status_count[StatusNoSpace] == no_space_before)
        fx_report::error($sformatf("round %0d: the pool was never exhausted", round));

      // Deletes push the stack over its spill point
      begin
        key_t doomed[$] = env.key_list[0];
        doomed.shuffle();
        for (int i = 0; i < doomed.size() * 4 / 5; i++) post_any(cmd(OpDelete, 0, doomed[i]));
      end
      settle();
      env.read_reg(fx_regs::StackDepth, depth);
      $display("round %0d: %0d keys, STACK_DEPTH %0d after the deletes", round, env.model.trees[0].size(), depth);

      // Allocations that must all succeed take the stack under its refill point
      run_inserts(room(), 0);
      env.read_reg(fx_regs::StackDepth, depth);
      $display("round %0d: %0d keys, STACK_DEPTH %0d after the inserts", round, env.model.trees[0].size(), depth);
    end
    if (env.mem.free_list_reads == 0) fx_report::error("the free stack was never refilled");
  endtask
endclass

// Flush, reset and restore of the tree table, BUMP and STACK_DEPTH
class fx_test_flush_restore extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 4000;
  endfunction

  task traffic_mix(int unsigned n);
    repeat (n) post_any(mixed($urandom_range(2), 35, 45));
    settle();
  endtask

  task body();
    bit [31:0] roots[NumTrees], infos[NumTrees], bump, depth;
    env.builder.dense_ids = 1;
    env.builder.root_children_max = 3;
    env.build(0, 3);
    env.build(1, 2);
    env.build(2, 0);
    env.hand_in_built();
    env.set_pool_size(env.builder.bump + 300);
    env.balance = 1;
    env.enable_rings();
    traffic_mix(2000);

    // Stop, flush, save
    env.stop_agents();
    env.check_trees();
    for (int t = 0; t < NumTrees; t++) begin
      env.drv.write(fx_regs::TreeSel, t);
      env.read_reg(fx_regs::TreeRoot, roots[t]);
      env.read_reg(fx_regs::TreeInfo, infos[t]);
    end
    env.read_reg(fx_regs::Bump, bump);
    env.read_reg(fx_regs::StackDepth, depth);
    $display("saved BUMP %0d, STACK_DEPTH %0d, roots %0d %0d %0d, TREE_INFO 0x%08h 0x%08h 0x%08h", bump, depth,
             roots[0], roots[1], roots[2], infos[0], infos[1], infos[2]);

    // Reset, restore. A STACK_DEPTH write may start a refill, so the tree
    // table goes first and every write that needs IDLE waits for it.
    env.reset();
    env.configure();
    for (int t = 0; t < NumTrees; t++) begin
      env.drv.write(fx_regs::TreeSel, t);
      env.drv.write(fx_regs::TreeRoot, roots[t]);
      env.drv.write(fx_regs::TreeInfo, infos[t] & 32'h10f);
      env.wait_idle();
      env.drv.write(fx_regs::TreeCmd, 1);
      env.expect_reg(fx_regs::TreeInfo, infos[t] & 32'h10f, 32'h10f, $sformatf("tree %0d restored", t));
      env.expect_reg(fx_regs::TreeCsn, 0, '1, $sformatf("CSN of tree %0d after reset", t));
    end
    env.wait_idle();
    env.drv.write(fx_regs::Bump, bump);
    env.wait_idle();
    env.drv.write(fx_regs::StackDepth, depth);
    env.expect_reg(fx_regs::Bump, bump, '1, "BUMP restored");
    env.expect_reg(fx_regs::StackDepth, depth, '1, "STACK_DEPTH restored");
    env.expect_reg(fx_regs::Status, 0, 32'h8, "no write rejected during the restore");
    for (int t = 0; t < 3; t++) begin
      bit [31:0] root, info;
      env.drv.write(fx_regs::TreeSel, t);
      env.read_reg(fx_regs::TreeRoot, root);
      env.read_reg(fx_regs::TreeInfo, info);
      $display("tree %0d restored: root %0d TREE_INFO 0x%08h", t, root, info);
    end
    foreach (env.model.csn[t]) env.model.csn[t] = 0;
    foreach (env.sb.pending[t]) env.sb.pending[t].delete();
    env.check_trees();
    env.enable_rings();
    traffic_mix(2000);
    env.drain();
  endtask
endclass

// The two protocol model counterexamples, as far as the ports can steer them
class fx_test_protocol_cases extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 400;
  endfunction

  // Full root leaf, one never-used node, and a merge that frees one more while
  // a stream of SEARCHes on the merged tree keeps readers in flight
  task no_space_with_limbo();
    key_t k3, merge_key;
    bit [31:0] limbo;
    env.builder.dense_ids = 1;
    env.builder.root_leaf_fill = 30;
    env.build(0, 1);
    env.builder.root_leaf_fill = 0;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.builder.fill = fx_tree_builder::FillMin;
    env.build(1, 2);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.hand_in_built();
    env.set_pool_size(env.builder.bump + 1);
    env.model.shapes[0] = env.builder.images[0];
    env.balance = 1;
    do k3 = {$urandom, $urandom}; while (env.model.trees[0].kv.exists(k3));
    merge_key = env.key_list[1][3];
    env.enable_rings();

    env.mem.read_latency = 200;
    env.mem.read_jitter = 100;
    repeat (40) env.agents[1].push(env.lookup(1, OpSearch));
    env.cycles(20);
    env.agents[2].push(cmd(OpDelete, 1, merge_key));
    while (env.agents[2].busy()) env.cycles(1);
    env.read_reg(fx_regs::LimboCount, limbo);
    $display("after the merge: LIMBO_COUNT %0d", limbo);
    env.mem.read_latency = 4;
    env.mem.read_jitter = 3;

    // One free node plus the merged one: the split of the root leaf fits
    env.model.free_nodes = 2;
    env.agents[0].push(cmd(OpInsert, 0, k3));
    repeat (20) env.agents[1].push(env.lookup(1, OpSearch));
    env.drain();
    env.model.free_nodes = -1;
    env.agents[0].push(cmd(OpSearch, 0, k3));
    env.agents[0].push(cmd(OpCount, 0, 0, '1));
    settle();
  endtask

  // Left leaf of 15 keys below k2, right leaf of 16 with k2 smallest and k3 in it
  task overwrite_into_reused_leaf(int unsigned trials);
    if (!env.agents[0].running) env.enable_rings();
    for (int trial = 0; trial < trials; trial++) begin
      int unsigned t = 4 + trial;
      fx_tree_image img;
      key_t k1, k2, k3;
      env.builder.root_children_min = 2;
      env.builder.root_children_max = 2;
      env.builder.leaf_fills = '{15, 16};
      env.build(t, 2);
      env.hand_in_built();
      img = env.builder.images[t];
      k1 = img.levels[0][0].keys[$urandom_range(14)];
      k2 = img.levels[0][1].keys[0];
      k3 = img.levels[0][1].keys[$urandom_range(15, 1)];
      env.mem.read_jitter = $urandom_range(40);
      env.agents[0].push(cmd(OpDelete, t, k1));
      env.agents[0].push(cmd(OpDelete, t, k3));
      env.cycles($urandom_range(30));
      begin
        fx_cmd c = cmd(OpInsert, t, k2);
        c.desc.value = 1;
        env.agents[1].push(c);
      end
      env.drain();
      env.agents[1].push(cmd(OpSearch, t, k2));
      env.agents[1].push(cmd(OpCount, t, 0, '1));
      settle();
    end
  endtask

  task body();
    int unsigned which = 0;
    void'($value$plusargs("CASE=%d", which));
    min_commands = 0;
    if (which != 1) begin
      no_space_with_limbo();
      min_commands += 64;
    end
    env.set_pool_size(fx_layout::PoolNodes);
    if (which != 2) begin
      overwrite_into_reused_leaf(48);
      min_commands += 48 * 5;
    end
  endtask
endclass
