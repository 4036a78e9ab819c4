// Tree latch races, pool exhaustion under a structural change, ring re-enable and status coverage

class fx_latch_test extends fx_error_test;
  // New keys posted and not yet replayed into the model
  bit planned[key_t];

  // Commands posted that the replay must check
  longint unsigned pushed;

  function new(fx_env env);
    super.new(env);
  endfunction

  function void push(int unsigned ring, fx_cmd c);
    env.agents[ring].push(c);
    pushed++;
  endfunction

  function void post(fx_cmd c, bit [7:0] mask = 8'hff);
    post_any(c, mask);
    pushed++;
  endfunction

  // A key that lies in the leaf's fences and is in neither the model nor the plan
  function key_t fresh_key(int unsigned tree, fx_node leaf);
    key_t sorted[$] = leaf.keys;
    sorted.sort();
    for (int tries = 0; tries < 200; tries++) begin
      int unsigned j = $urandom_range(sorted.size() - 1);
      key_t lo = sorted[j];
      key_t hi = (j + 1 < sorted.size()) ? sorted[j + 1] : (leaf.high_inf ? '1 : leaf.high);
      key_t k;
      if (hi - lo < 2) continue;
      k = lo + 1 + ({$urandom, $urandom} % (hi - lo - 1));
      if (env.model.trees[tree].kv.exists(k) || planned.exists(k)) continue;
      planned[k] = 1;
      return k;
    end
    $fatal(1, "no free key in the leaf of %0d keys from 0x%016h", leaf.keys.size(), leaf.keys[0]);
  endfunction

  function fx_cmd insert_into(int unsigned tree, fx_node leaf);
    return cmd(OpInsert, tree, fresh_key(tree, leaf));
  endfunction

  function fx_cmd overwrite_in(int unsigned tree, fx_node leaf);
    return cmd(OpInsert, tree, leaf.keys[$urandom_range(leaf.keys.size() - 1)]);
  endfunction

  function key_t last_key(fx_node n);
    return n.keys[n.keys.size() - 1];
  endfunction

  // Lowest and highest key the leaves below a node hold
  function void node_range(fx_node n, output key_t lo, output key_t hi);
    fx_node first = n, last = n;
    while (first.level > 0) first = first.children[0];
    while (last.level > 0) last = last.children[last.children.size() - 1];
    lo = first.keys[0];
    hi = last_key(last);
  endfunction

  // Lookups whose answers depend on the leaf and the keys just posted
  function fx_cmd probe(int unsigned tree, fx_node leaf, key_t around);
    case ($urandom_range(5))
      0: return cmd(OpSearch, tree, around);
      1: return cmd(OpPred, tree, around + $urandom_range(1));
      2: return cmd(OpSucc, tree, around - $urandom_range(1));
      3: return cmd(OpCount, tree, leaf.keys[0], last_key(leaf));
      4: return cmd(OpCount, tree, 0, '1);
      default: return cmd(OpSearch, tree, leaf.keys[$urandom_range(leaf.keys.size() - 1)]);
    endcase
  endfunction

  // Rings picked at random without repeats
  function void distinct_rings(int unsigned n, ref int unsigned rings[$]);
    rings.delete();
    for (int r = 0; r < NumRings; r++) rings.push_back(r);
    rings.shuffle();
    while (rings.size() > n) void'(rings.pop_back());
  endfunction

  task settle_latch();
    settle();
    planned.delete();
  endtask

  function fx_node pick_leaf(fx_tree_image img, int unsigned lo_fill, int unsigned hi_fill);
    fx_node found[$];
    foreach (img.levels[0][i])
      if (img.levels[0][i].keys.size() >= lo_fill && img.levels[0][i].keys.size() <= hi_fill)
        found.push_back(img.levels[0][i]);
    if (found.size() == 0) return null;
    return found[$urandom_range(found.size() - 1)];
  endfunction

  // Bounded wait for LIMBO_COUNT to read 0 once the engine is idle
  task wait_limbo_empty(string when);
    bit [31:0] limbo;
    for (int polls = 0; polls < 2000; polls++) begin
      env.read_reg(fx_regs::LimboCount, limbo);
      if (limbo == 0) return;
      env.cycles(20);
    end
    fx_report::error($sformatf("%s: LIMBO_COUNT still %0d with the engine idle", when, limbo));
  endtask
endclass

// Two new keys and an overwrite into one leaf from different rings, back to back
class fx_test_leaf_edit_pair extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  task body();
    env.enable_rings();
    for (int round = 0; round < 4; round++) begin
      env.mem.read_jitter = 3 + 10 * round;
      for (int t = 0; t < 16; t++) begin
        env.builder.fill = fx_tree_builder::FillRandom;
        env.builder.root_children_min = 3;
        env.builder.root_children_max = 6;
        env.build(t, (t % 4 == 3) ? 3 : 2);
      end
      env.hand_in_built();

      for (int t = 0; t < 16; t++) begin
        fx_node leaf = pick_leaf(env.builder.images[t], MinFill + 2, NodeEntries - 3);
        int unsigned rings[$];
        key_t first, second;
        fx_cmd c;
        if (leaf == null) continue;
        distinct_rings(5, rings);
        c = insert_into(t, leaf);
        first = c.desc.key;
        env.agents[rings[0]].push(c);
        c = insert_into(t, leaf);
        second = c.desc.key;
        env.agents[rings[1]].push(c);
        env.agents[rings[2]].push(overwrite_in(t, leaf));

        // A delete beside them on odd rounds, still a leaf edit
        if (round % 2 == 1) begin
          env.agents[rings[3]].push(cmd(OpDelete, t, leaf.keys[$urandom_range(leaf.keys.size() - 1)]));
        end
        env.agents[rings[4]].push(cmd(OpSearch, t, first));
        env.agents[rings[4]].push(cmd(OpSearch, t, second));
        env.agents[rings[4]].push(cmd(OpCount, t, leaf.keys[0], last_key(leaf)));
        repeat (4) post(probe(t, leaf, $urandom_range(1) ? first : second));
        env.cycles($urandom_range(40));
      end
      settle_latch();
    end
    min_commands = pushed;
  endtask
endclass

// A leaf edit beside a split that also splits the leaf's full parent
class fx_test_leaf_edit_parent_split extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 800;
  endfunction

  task body();
    env.enable_rings();
    for (int round = 0; round < 4; round++) begin
      int unsigned height = (round % 2) ? 2 : 3;
      env.mem.read_jitter = 3 + 12 * (round / 2);

      // Full parents over leaves that alternate full and 20 keys
      for (int t = 0; t < 8; t++) begin
        int unsigned leaves = (height == 3) ? 60 : 30;
        env.builder.fill = fx_tree_builder::FillMax;
        env.builder.root_children_min = (height == 3) ? 2 : 30;
        env.builder.root_children_max = env.builder.root_children_min;
        env.builder.leaf_fills.delete();
        for (int i = 0; i < leaves; i++) env.builder.leaf_fills.push_back((i % 2) ? 20 : NodeEntries);
        env.build(t, height);
        env.builder.leaf_fills.delete();
      end
      env.hand_in_built();

      for (int t = 0; t < 8; t++) begin
        fx_tree_image img = env.builder.images[t];
        fx_node parent = img.levels[1][$urandom_range(img.levels[1].size() - 1)];
        int unsigned at = 2 * $urandom_range(13, 1);
        fx_node full = parent.children[at];
        fx_node left = parent.children[at - 1], right = parent.children[at + 1];
        key_t lo, hi;
        int unsigned rings[$];
        distinct_rings(8, rings);
        node_range(parent, lo, hi);
        if (full.keys.size() != NodeEntries || left.keys.size() != 20)
          $fatal(1, "leaf_edit_parent_split: unexpected leaf fills %0d and %0d", full.keys.size(), left.keys.size());

        env.agents[rings[0]].push(insert_into(t, full));
        env.agents[rings[1]].push(insert_into(t, left));
        env.agents[rings[2]].push(insert_into(t, right));
        env.agents[rings[3]].push(cmd(OpDelete, t, left.keys[$urandom_range(19)]));
        env.agents[rings[1]].push(insert_into(t, right));
        env.agents[rings[4]].push(cmd(OpCount, t, lo, hi));
        env.agents[rings[5]].push(cmd(OpCount, t, 0, '1));
        env.agents[rings[6]].push(cmd(OpSucc, t, last_key(full)));
        env.agents[rings[7]].push(cmd(OpPred, t, right.keys[0]));
        repeat (6) post(probe(t, $urandom_range(1) ? left : right, full.keys[$urandom_range(29)]));
        env.cycles($urandom_range(60));
      end
      settle_latch();

      // A full root that split raises the height
      for (int t = 0; t < 8; t++) begin
        bit [31:0] info;
        env.drv.write(fx_regs::TreeSel, t);
        env.read_reg(fx_regs::TreeInfo, info);
        if (height == 2 && info[3:0] != 3)
          fx_report::error($sformatf("tree %0d: height %0d after its full root split, expected 3", t, info[3:0]));
      end
    end
    min_commands = pushed;
  endtask
endclass

// SEARCH, PRED, SUCC and COUNT from other rings between inserts into one leaf
class fx_test_lookup_during_edit extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  task body();
    env.enable_rings();
    for (int round = 0; round < 3; round++) begin
      env.mem.read_jitter = 3 + 15 * round;
      for (int t = 0; t < 8; t++) begin
        env.builder.fill = fx_tree_builder::FillRandom;
        env.builder.root_children_min = 3;
        env.builder.root_children_max = 5;
        env.build(t, 2 + (t % 2));
      end
      env.hand_in_built();

      for (int t = 0; t < 8; t++) begin
        fx_node leaf = pick_leaf(env.builder.images[t], MinFill, 18);
        key_t added[$];
        if (leaf == null) leaf = pick_leaf(env.builder.images[t], MinFill, NodeEntries - 4);
        if (leaf == null) continue;

        // Ten new keys at most keep the leaf below 30
        for (int i = 0; i < 10 && leaf.keys.size() + i < NodeEntries; i++) begin
          fx_cmd c = insert_into(t, leaf);
          added.push_back(c.desc.key);
          push(i % 2, c);
          repeat (3) begin
            key_t around = added[$urandom_range(added.size() - 1)];
            push($urandom_range(7, 2), probe(t, leaf, around));
          end
          if (i % 3 == 0) env.cycles($urandom_range(12));
        end
        foreach (added[i]) begin
          push(2 + i % 6, cmd(OpSearch, t, added[i]));
        end
      end
      settle_latch();
    end
    min_commands = pushed;
  endtask
endclass

// Count-adds of leaf edits beside splits, then counts of ranges and the whole tree
class fx_test_count_add_race extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  task body();
    env.enable_rings();
    for (int round = 0; round < 3; round++) begin
      env.mem.read_jitter = 3 + 15 * round;
      for (int t = 0; t < 6; t++) begin
        env.builder.fill = fx_tree_builder::FillAlternate;
        env.builder.root_children_min = 3;
        env.builder.root_children_max = 3;
        env.build(t, 3);
      end
      env.hand_in_built();

      for (int t = 0; t < 6; t++) begin
        fx_tree_image img = env.builder.images[t];
        fx_node partial[$], full[$];
        foreach (img.levels[0][i]) begin
          if (img.levels[0][i].keys.size() == NodeEntries) full.push_back(img.levels[0][i]);
          else if (img.levels[0][i].keys.size() < NodeEntries - 2) partial.push_back(img.levels[0][i]);
        end
        partial.shuffle();
        full.shuffle();
        for (int i = 0; i < 8; i++) begin
          if (i < partial.size()) push(i % 4, insert_into(t, partial[i]));
          if (i < 4 && i < full.size()) push(4 + i % 2, insert_into(t, full[i]));
          push(6, cmd(OpCount, t, 0, '1));
          push(7, env.lookup(t, OpCount));
          if (i < full.size()) push(7, cmd(OpCount, t, full[i].keys[0], last_key(full[i])));
          env.cycles($urandom_range(20));
        end
      end
      env.drain();

      // Counts of random ranges once every add has retired
      for (int t = 0; t < 6; t++) repeat (30) begin
        post(env.lookup(t, OpCount));
      end
      settle_latch();
    end
    min_commands = pushed;
  endtask
endclass

// A leaf at 29 keys gets two new keys from two rings at once, so one of them
// finds it full. The mirror case drains a leaf at 16 with two deletes.
class fx_test_leaf_fill_race extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 800;
  endfunction

  task body();
    env.enable_rings();
    for (int round = 0; round < 4; round++) begin
      bit drain_case = round >= 2;
      env.mem.read_jitter = 3 + 20 * (round % 2);
      for (int t = 0; t < 16; t++) begin
        int unsigned leaves = $urandom_range(5, 3);
        int unsigned target = $urandom_range(leaves - 1);
        env.builder.fill = fx_tree_builder::FillRandom;
        env.builder.root_children_min = leaves;
        env.builder.root_children_max = leaves;
        env.builder.leaf_fills.delete();
        for (int i = 0; i < leaves; i++)
          env.builder.leaf_fills.push_back(i == target ? (drain_case ? MinFill + 1 : NodeEntries - 1)
                                                       : $urandom_range(drain_case ? 20 : 28, MinFill));
        env.build(t, 2);
        env.builder.leaf_fills.delete();
      end
      env.hand_in_built();

      for (int t = 0; t < 16; t++) begin
        fx_node leaf = pick_leaf(env.builder.images[t], drain_case ? MinFill + 1 : NodeEntries - 1,
                                 drain_case ? MinFill + 1 : NodeEntries - 1);
        int unsigned rings[$];
        key_t first, second;
        distinct_rings(4, rings);
        if (drain_case) begin
          int unsigned i = $urandom_range(leaf.keys.size() - 1);
          int unsigned j = (i + 1 + $urandom_range(leaf.keys.size() - 2)) % leaf.keys.size();
          first = leaf.keys[i];
          second = leaf.keys[j];
          env.agents[rings[0]].push(cmd(OpDelete, t, first));
          env.agents[rings[1]].push(cmd(OpDelete, t, second));
        end else begin
          fx_cmd c = insert_into(t, leaf);
          first = c.desc.key;
          env.agents[rings[0]].push(c);
          c = insert_into(t, leaf);
          second = c.desc.key;
          env.agents[rings[1]].push(c);
        end
        env.agents[rings[2]].push(cmd(OpSearch, t, first));
        env.agents[rings[3]].push(cmd(OpSearch, t, second));
        env.agents[rings[2]].push(cmd(OpCount, t, leaf.keys[0], last_key(leaf)));
        env.agents[rings[3]].push(cmd(OpCount, t, 0, '1));
        repeat (4) post(probe(t, leaf, first));
        env.cycles($urandom_range(30));
      end
      settle_latch();
    end
    min_commands = pushed;
  endtask
endclass

// A cascade that needs more nodes than the pool holds, beside leaf edits on
// the same tree, then nodes freed by deletes and the same cascade again
class fx_test_no_space_exclusive extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 300;
  endfunction

  task body();
    fx_tree_image img, empty_shape;
    fx_node full_leaves[$], partial_leaves[$];
    key_t doomed[$];
    bit [31:0] info;
    int unsigned freed;
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillAlternate;
    env.builder.root_children_min = 30;
    env.builder.root_children_max = 30;
    env.build(0, 2);
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.build(1, 2);
    env.hand_in_built();
    img = env.builder.images[0];
    freed = env.builder.images[1].node_count;
    foreach (img.levels[0][i]) begin
      if (img.levels[0][i].keys.size() == NodeEntries) full_leaves.push_back(img.levels[0][i]);
      else if (img.levels[0][i].keys.size() <= NodeEntries - 3) partial_leaves.push_back(img.levels[0][i]);
    end
    full_leaves.shuffle();
    partial_leaves.shuffle();
    if (full_leaves.size() < 3 || partial_leaves.size() < 6) $fatal(1, "no_space_exclusive: tree 0 lacks full or partial leaves");

    // Two free nodes against a need of three for every full leaf
    env.set_pool_size(env.builder.bump + 2);
    env.model.free_nodes = 2;
    env.model.shapes[0] = img;
    env.balance = 1;
    env.enable_rings();
    env.check_trees();

    for (int i = 0; i < 3; i++) begin
      fx_cmd c = insert_into(0, full_leaves[i]);
      if (env.model.insert_need(0, c.desc.key) != 3) $fatal(1, "no_space_exclusive: need %0d, expected 3", env.model.insert_need(0, c.desc.key));
      push(i, c);
      push(i, cmd(OpSearch, 0, c.desc.key));
    end
    for (int i = 0; i < 6; i++) begin
      push(3 + i % 3, insert_into(0, partial_leaves[i]));
      push(3 + i % 3, overwrite_in(0, full_leaves[i % 3]));
    end
    push(6, cmd(OpCount, 0, 0, '1));
    repeat (120) post(env.lookup(0), 8'hc0);
    settle_latch();
    if (env.sb.status_count[StatusNoSpace] < 3) fx_report::error($sformatf("%0d INSERTs completed NO_SPACE, expected 3", env.sb.status_count[StatusNoSpace]));
    env.drv.write(fx_regs::TreeSel, 0);
    env.expect_reg(fx_regs::TreeInfo, 2, 32'hf, "height of tree 0 after NO_SPACE");

    // Tree 1 deleted to empty frees all of its nodes
    doomed = env.key_list[1];
    doomed.shuffle();
    foreach (doomed[i]) post(cmd(OpDelete, 1, doomed[i]));
    repeat (40) post(env.lookup(0), 8'hc0);
    settle_latch();
    env.drv.write(fx_regs::TreeSel, 1);
    env.expect_reg(fx_regs::TreeInfo, 0, 32'hf, "height of the emptied tree 1");
    wait_limbo_empty("after tree 1 was emptied");

    // The cascade fits now, beside overwrites
    env.model.free_nodes = 2 + freed;
    env.model.shapes[0] = img;
    begin
      fx_cmd c = insert_into(0, full_leaves[0]);
      push(0, c);
      push(0, cmd(OpSearch, 0, c.desc.key));
    end
    for (int i = 0; i < 6; i++) post(overwrite_in(0, partial_leaves[i]), 8'h0e);
    repeat (60) post(env.lookup(0), 8'hf0);
    settle_latch();
    env.drv.write(fx_regs::TreeSel, 0);
    env.read_reg(fx_regs::TreeInfo, info);
    if (info[3:0] != 3) fx_report::error($sformatf("tree 0 height %0d after the cascade, expected 3", info[3:0]));

    // An insert into the empty tree takes one node of the two left
    empty_shape = new();
    empty_shape.height = 0;
    env.model.shapes[1] = empty_shape;
    push(1, cmd(OpInsert, 1, {$urandom, $urandom}));
    push(1, cmd(OpMin, 1, 0));
    settle_latch();
    min_commands = pushed;
  endtask
endclass

// Reset at several points of a mix of splits, leaf edits and deletes, an
// access in the first cycle after it, and every tree empty afterwards
class fx_test_reset_latch_traffic extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1200;
  endfunction

  task build_trees();
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillAlternate;
    env.builder.root_children_min = 3;
    env.builder.root_children_max = 3;
    env.build(0, 3);
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 4;
    env.build(1, 2);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.build(2, 2);
  endtask

  function fx_cmd next_cmd();
    int unsigned t = $urandom_range(2);
    fx_tree_image img = env.builder.images[t];
    fx_node leaf = img.levels[0][$urandom_range(img.levels[0].size() - 1)];
    case ($urandom_range(4))
      0, 1: return insert_into(t, leaf);
      2: return delete_existing(t);
      3: return overwrite_in(t, leaf);
      default: return env.lookup(t);
    endcase
  endfunction

  // Updates posted whose completion has not been written
  function int unsigned updates_open();
    int unsigned n = 0;
    foreach (env.agents[r]) begin
      fx_ring_agent agent = env.agents[r];
      longint unsigned written = agent.written + env.mem.cpl_writes[r].size();
      for (longint unsigned i = written - agent.consumed; i < agent.posted.size(); i++)
        if (fx_ref_model::is_writer(agent.posted[i].desc.opcode)) n++;
    end
    return n;
  endfunction

  task body();
    int unsigned offsets[4] = '{30, 200, 700, 2000};
    longint unsigned checked_commands = 0;
    int unsigned landed = 0;
    build_trees();
    env.hand_in_built();
    env.enable_rings();

    foreach (offsets[round]) begin
      int unsigned offset = offsets[round] + $urandom_range(30);
      int unsigned open, reads;

      // Node reads slow enough that updates hold their latches across them
      env.mem.read_latency = 20;
      env.mem.read_jitter = 20;
      repeat (600) post(next_cmd());
      env.cycles(offset);

      // Stop at a moment with updates in flight and node reads outstanding
      for (int wait_cycles = 0; wait_cycles < 400; wait_cycles++) begin
        if (updates_open() != 0 && env.mem.outstanding(fx_axi_mem::KindNodeRead) != 0) break;
        env.cycles(1);
      end
      env.stop_agents();
      open = updates_open();
      reads = env.mem.outstanding(fx_axi_mem::KindNodeRead);
      if (open != 0 && reads != 0) landed++;
      $display("round %0d: reset at least %0d cycles into the traffic, %0d commands done, %0d updates without a completion, %0d node reads and %0d node writes outstanding",
               round, offset, env.completed(), open, reads, env.mem.outstanding(fx_axi_mem::KindNodeWrite));
      env.mem.read_latency = 4;
      env.mem.read_jitter = 3;

      reset_with_access(1, 1, $sformatf("round %0d", round));
      forget_traffic();
      planned.delete();
      expect_reset_state($sformatf("after the reset of round %0d", round));
      env.configure();
      env.enable_rings();

      // Every tree is empty
      for (int t = 0; t < NumTrees; t++) begin
        push(t % 8, env.lookup(t, OpMin));
        push((t + 3) % 8, cmd(OpCount, t, 0, '1));
        push((t + 5) % 8, env.lookup(t, OpSearch));
      end
      drain_within(200000);
      checked_commands += 3 * NumTrees;

      // Fresh trees and checked traffic
      env.builder.reset_ids();
      build_trees();
      env.hand_in_built();
      repeat (300) post(next_cmd());
      settle_latch();
      checked_commands += 300;
    end
    $display("%0d of %0d resets landed with updates in flight and node reads outstanding", landed, $size(offsets));
    if (landed == 0) fx_report::error("no reset landed with updates in flight");
    min_commands = checked_commands;
  endtask
endclass

// An older leaf edit and a younger split wait on a split's exclusive hold of
// one tree, and can be released in one cycle
class fx_test_latch_release_waiters extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 900;
  endfunction

  task body();
    int unsigned trials = 0;
    env.enable_rings();
    for (int round = 0; round < 3; round++) begin
      env.mem.read_jitter = 3 + 12 * round;
      for (int t = 0; t < 12; t++) begin
        env.builder.fill = fx_tree_builder::FillRandom;
        env.builder.root_children_min = 2;
        env.builder.root_children_max = 3;
        env.builder.leaf_fills.delete();
        for (int i = 0; i < 200; i++) env.builder.leaf_fills.push_back(($urandom_range(2) == 0) ? 20 : NodeEntries);
        env.build(t, 3);
        env.builder.leaf_fills.delete();
      end
      env.hand_in_built();

      for (int t = 0; t < 12; t++) begin
        fx_tree_image img = env.builder.images[t];
        fx_node level_one[$] = img.levels[1];
        fx_node parent, full[$], partial[$];
        key_t lo, hi;
        int unsigned rings[$];
        level_one.shuffle();
        foreach (level_one[p]) begin
          full.delete();
          partial.delete();
          foreach (level_one[p].children[c])
            if (level_one[p].children[c].keys.size() == NodeEntries) full.push_back(level_one[p].children[c]);
            else partial.push_back(level_one[p].children[c]);
          if (full.size() >= 2 && partial.size() >= 1) begin
            parent = level_one[p];
            break;
          end
        end
        if (parent == null) continue;
        trials++;
        full.shuffle();
        distinct_rings(5, rings);
        node_range(parent, lo, hi);

        // Holder, then the older shared waiter, then the younger exclusive one
        env.agents[rings[0]].push(insert_into(t, full[0]));
        env.cycles($urandom_range(8));
        env.agents[rings[1]].push(insert_into(t, partial[0]));
        env.cycles($urandom_range(8));
        env.agents[rings[2]].push(insert_into(t, full[1]));
        if (full.size() > 2 && $urandom_range(1)) env.agents[rings[2]].push(insert_into(t, full[2]));
        env.agents[rings[3]].push(cmd(OpCount, t, lo, hi));
        env.agents[rings[3]].push(cmd(OpCount, t, 0, '1));
        env.agents[rings[4]].push(cmd(OpSearch, t, partial[0].keys[0]));
        repeat (4) post(probe(t, partial[0], full[1].keys[0]));
        env.cycles($urandom_range(80));
      end
      settle_latch();
    end
    $display("%0d trials of a holder with an older shared and a younger exclusive waiter", trials);
    if (trials < 20) fx_report::error($sformatf("only %0d trials could be set up", trials));
    min_commands = pushed;
  endtask
endclass

// NO_SPACE on a full leaf, then lookups and edits on that tree keep working
class fx_test_no_space_recover extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 900;
  endfunction

  task body();
    fx_tree_image img;
    fx_node leaves[$];
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = 30;
    env.builder.root_children_max = 30;
    env.build(0, 2);
    env.hand_in_built();
    img = env.builder.images[0];
    foreach (img.levels[0][i]) leaves.push_back(img.levels[0][i]);
    env.set_pool_size(env.builder.bump + 1);
    env.model.free_nodes = 1;
    env.model.shapes[0] = img;
    env.balance = 1;
    env.enable_rings();

    // Every new key needs three nodes
    for (int i = 0; i < 4; i++) push(i, insert_into(0, leaves[$urandom_range(29)]));
    settle_latch();
    if (env.sb.status_count[StatusNoSpace] != 4) fx_report::error($sformatf("%0d of 4 INSERTs completed NO_SPACE", env.sb.status_count[StatusNoSpace]));

    // Lookups, overwrites and repeated lookups of the same keys
    for (int i = 0; i < 300; i++) begin
      fx_node leaf = leaves[$urandom_range(29)];
      key_t k = leaf.keys[$urandom_range(29)];
      post(cmd(OpSearch, 0, k));
      post(cmd(OpSearch, 0, k));
      if (i % 3 == 0) post(overwrite_in(0, leaf));
      if (i % 10 == 0) post(env.lookup(0));
    end
    settle_latch();

    // Deletes take leaves to 29, and new keys then fit without a node
    foreach (leaves[i]) if (i % 2 == 0) post(cmd(OpDelete, 0, leaves[i].keys[$urandom_range(29)]));
    repeat (60) post(env.lookup(0));
    settle_latch();
    env.model.free_nodes = -1;
    env.set_pool_size(env.pool_size + 200);
    foreach (leaves[i]) begin
      post(insert_into(0, leaves[i]));
      if (i % 5 == 0) post(insert_into(0, leaves[i]));
    end
    repeat (100) post(env.lookup(0));
    settle_latch();
    env.drv.write(fx_regs::TreeSel, 0);
    env.expect_reg(fx_regs::TreeInfo, 3, 32'hf, "height of tree 0 once splits had room");
    min_commands = pushed;
  endtask
endclass

// A level-1 ancestor pushed out of the node cache around an insert's
// count-adds, then COUNT and a split of that node. The cache has 64 sets
// indexed by the node id's low six bits, so the flood reads leaves of the
// ancestor's set, more of them than a set has ways.
class fx_test_evicted_ancestor extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 300;
  endfunction

  // Leaves of both trees in the ancestor's set that lie outside its subtree
  function void same_set(fx_node ancestor, fx_tree_image trees[2], ref fx_cmd found[$]);
    key_t lo, hi;
    found.delete();
    node_range(ancestor, lo, hi);
    foreach (trees[t])
      foreach (trees[t].levels[0][i]) begin
        fx_node leaf = trees[t].levels[0][i];
        if (leaf.id[5:0] != ancestor.id[5:0]) continue;
        if (t == 0 && leaf.keys[0] >= lo && leaf.keys[0] <= hi) continue;
        found.push_back(cmd(OpSearch, t, leaf.keys[0]));
      end
    found.shuffle();
  endfunction

  task body();
    fx_tree_image img, big, both[2];
    fx_node candidates[$];
    int unsigned landed = 0, trials = 0;
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.build(1, 4);
    big = env.builder.images[1];
    env.builder.fill = fx_tree_builder::FillAlternate;
    env.build(0, 4);
    env.hand_in_built();
    img = env.builder.images[0];
    both[0] = img;
    both[1] = big;
    $display("tree 0: %0d nodes at height 4, tree 1: %0d nodes", img.node_count, big.node_count);

    // Level-1 nodes at 30 children with both full and partial leaves
    foreach (img.levels[1][i]) begin
      int unsigned full = 0;
      foreach (img.levels[1][i].children[c]) if (img.levels[1][i].children[c].keys.size() == NodeEntries) full++;
      if (img.levels[1][i].children.size() == NodeEntries && full != 0 && full != NodeEntries)
        candidates.push_back(img.levels[1][i]);
    end
    if (candidates.size() < 8) $fatal(1, "evicted_ancestor: only %0d full level-1 nodes", candidates.size());
    candidates.shuffle();
    env.mem.read_latency = 40;
    env.mem.read_jitter = 10;
    env.enable_rings();

    for (int i = 0; i < 8; i++) begin
      fx_node ancestor = candidates[i];
      fx_node partial[$], full[$];
      fx_cmd flood[$];
      key_t lo, hi;
      longint unsigned posted_at, done_at;
      longint unsigned read_cycles[$];
      bit watching = 1;
      foreach (ancestor.children[c])
        if (ancestor.children[c].keys.size() == NodeEntries) full.push_back(ancestor.children[c]);
        else partial.push_back(ancestor.children[c]);
      node_range(ancestor, lo, hi);
      same_set(ancestor, both, flood);
      if (flood.size() < 12) continue;

      // Warm the ancestor and the leaf
      push(0, cmd(OpSearch, 0, partial[0].keys[0]));
      settle_latch();

      // Memory reads of the ancestor from now on
      fork
        begin
          longint unsigned seen = env.mem.reads_of(ancestor.id);
          while (watching) begin
            env.cycles(1);
            if (env.mem.reads_of(ancestor.id) != seen) begin
              seen = env.mem.reads_of(ancestor.id);
              read_cycles.push_back(env.axi.cycle);
            end
          end
        end
      join_none

      // The flood first, the insert a random time later, so its fills land
      // around the insert's leaf edit on different trials
      foreach (flood[f]) if (f < 20) push(2 + f % 6, flood[f]);
      env.cycles($urandom_range(70));
      posted_at = env.axi.cycle;
      push(0, insert_into(0, partial[0]));
      push(1, cmd(OpCount, 0, lo, hi));
      push(1, cmd(OpCount, 0, 0, '1));
      env.drain();
      done_at = env.agents[0].cpl_cycles[$];
      watching = 0;
      env.cycles(2);
      trials++;
      foreach (read_cycles[r]) if (read_cycles[r] > posted_at && read_cycles[r] < done_at) begin
        landed++;
        break;
      end
      $display("trial %0d: ancestor %0d, %0d flood leaves in its set, %0d memory reads of it since the warm-up, insert from cycle %0d to %0d",
               i, ancestor.id, flood.size(), read_cycles.size(), posted_at, done_at);

      // COUNT, then a split of the ancestor through one of its full leaves
      push(1, cmd(OpCount, 0, lo, hi));
      push(0, insert_into(0, full[$urandom_range(full.size() - 1)]));
      push(1, cmd(OpCount, 0, lo, hi));
      push(1, cmd(OpCount, 0, 0, '1));
      for (int n = 0; n < 20; n++) push(2 + n % 6, env.lookup(0));
      settle_latch();
    end
    $display("ancestor read from memory while its insert was in flight in %0d of %0d trials", landed, trials);
    if (trials < 4) fx_report::error($sformatf("only %0d trials had enough leaves in the ancestor's set", trials));
    if (landed == 0) fx_report::error("the ancestor was never read from memory while its insert was in flight");
    env.mem.read_latency = 4;
    env.mem.read_jitter = 3;
    min_commands = pushed;
  endtask
endclass

// A long SCAN of one tree beside a merge-heavy DELETE stream on another.
// The interface specification gives no bound on the DELETE latency, so the
// run prints it with and without the scan.
class fx_test_scan_beside_merges extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 600;
  endfunction

  // Deletes of ring 2 from descriptor arrival to completion write, in cycles
  task delete_run(int unsigned count, bit with_scan, output longint unsigned worst, output real mean,
                  output longint unsigned scan_done_at, output longint unsigned deletes_done_at);
    fx_ring_agent agent = env.agents[2];
    fx_cmd scan;
    int unsigned arrived_base = env.mem.desc_arrival[2].size();
    int unsigned written_base = agent.cpl_cycles.size();
    key_t doomed[$] = env.key_list[1];
    longint unsigned total = 0, scan_from = 0;
    doomed.shuffle();
    worst = 0;
    scan_done_at = 0;

    // Every leaf of the delete tree resident before the run
    foreach (doomed[i]) if (i % 8 == 0) push(1, cmd(OpSearch, 1, doomed[i]));
    env.drain();
    arrived_base = env.mem.desc_arrival[2].size();
    written_base = agent.cpl_cycles.size();
    if (with_scan) begin
      scan = cmd(OpScan, 0, 0, '1);
      scan.desc.max_count = env.key_list[0].size();
      scan.scan_span = 16 * env.key_list[0].size();
      scan.desc.out_addr = env.scan_buffer(scan.scan_span);
      scan_from = env.axi.cycle;
      push(0, scan);
      env.cycles(200);
    end
    for (int i = 0; i < count; i++) agent.push(cmd(OpDelete, 1, doomed[i]));
    env.wait_agents();
    deletes_done_at = agent.cpl_cycles[$];
    if (with_scan) begin
      scan_done_at = env.agents[0].cpl_cycles[$];
      $display("SCAN of %0d pairs from posting to completion write: %0d cycles", scan.desc.max_count,
               scan_done_at - scan_from);
    end
    for (int i = 0; i < count; i++) begin
      longint unsigned span = agent.cpl_cycles[written_base + i] - env.mem.desc_arrival[2][arrived_base + i];
      total += span;
      if (span > worst) worst = span;
    end
    mean = real'(total) / count;
    env.wait_idle();
    env.sb.replay();
    env.refresh_keys();
  endtask

  task body();
    longint unsigned worst_alone, worst_beside, scan_end, deletes_end, unused;
    real mean_alone, mean_beside;
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 4;
    env.build(0, 3);
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 6;
    env.builder.root_children_max = 6;
    env.build(1, 3);
    env.hand_in_built();
    env.agents[2].max_batch = 4;
    env.mem.read_latency = 60;
    env.mem.read_jitter = 0;
    env.enable_rings(8'h07);
    $display("tree 0: %0d keys to scan, tree 1: %0d keys at minimum fill", env.key_list[0].size(),
             env.key_list[1].size());

    delete_run(250, 0, worst_alone, mean_alone, unused, deletes_end);
    delete_run(250, 1, worst_beside, mean_beside, scan_end, deletes_end);
    $display("DELETE_LATENCY alone: worst %0d cycles, mean %0.1f", worst_alone, mean_alone);
    $display("DELETE_LATENCY beside the scan: worst %0d cycles, mean %0.1f", worst_beside, mean_beside);
    $display("scan completion written at cycle %0d, last DELETE completion at cycle %0d", scan_end, deletes_end);
    env.mem.read_latency = 4;
    env.check_trees();
    min_commands = pushed + 500;
  endtask
endclass

// RING_CTRL.ENABLE written 0 and then 1 while RING_STATUS.ACTIVE reads 1.
// The enable must be refused, the ring left as it was and its commands
// completed into it once each.
class fx_test_ring_reenable_refused extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 30;
  endfunction

  task ring_regs(int unsigned ring, output bit [31:0] values[6]);
    bit [11:0] offsets[6] = '{fx_regs::SqHead, fx_regs::SqTail, fx_regs::CqHead, fx_regs::CqTail,
                              fx_regs::RingCtrl, fx_regs::RingStatus};
    foreach (offsets[i]) env.read_reg(fx_regs::ring(ring, offsets[i]), values[i]);
  endtask

  // Completions of every command posted so far, within a cycle budget
  task wait_done(fx_ring_agent agent, int unsigned limit, string when);
    longint unsigned start = env.axi.cycle;
    while (agent.busy() && env.axi.cycle - start < limit) env.cycles(1);
    if (agent.busy())
      fx_report::error($sformatf("%s: %0d commands of ring %0d without a completion after %0d cycles", when,
                                 agent.posted.size() + agent.to_post.size(), agent.ring, limit));
  endtask

  task body();
    fx_ring_agent agent = env.agents[0];
    bit [31:0] was[6], now[6], status;
    env.build(5, 3);
    env.hand_in_built();
    agent.sq_log = 4;
    agent.cq_log = 4;
    env.enable_rings(8'h01);

    for (int round = 0; round < 3; round++) begin
      int unsigned posted = 5 + 3 * round;

      // Commands fetched and held in the engine by slow node reads
      env.mem.read_latency = 600;
      env.mem.read_jitter = 0;
      for (int i = 0; i < posted; i++) agent.push(env.lookup(5));
      while (agent.to_post.size() != 0) env.cycles(1);
      env.cycles(900);
      env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), status);
      if (!status[1]) $fatal(1, "round %0d: ring 0 not ACTIVE with %0d commands posted", round, posted);
      ring_regs(0, was);
      env.drv.write(fx_regs::ring(0, fx_regs::RingCtrl), 0);
      env.expect_reg(fx_regs::ring(0, fx_regs::RingCtrl), 0, 1, "RING_CTRL.ENABLE after a write of 0");
      env.drv.write(fx_regs::ring(0, fx_regs::RingCtrl), 1);
      ring_regs(0, now);
      $display("round %0d: before SQ_HEAD %0d SQ_TAIL %0d CQ_HEAD %0d CQ_TAIL %0d RING_CTRL 0x%0h RING_STATUS 0x%0h",
               round, was[0], was[1], was[2], was[3], was[4], was[5]);
      $display("round %0d: after  SQ_HEAD %0d SQ_TAIL %0d CQ_HEAD %0d CQ_TAIL %0d RING_CTRL 0x%0h RING_STATUS 0x%0h",
               round, now[0], now[1], now[2], now[3], now[4], now[5]);

      // Refused: ENABLE 0, pointers unchanged apart from the engine's own
      // progress, ENABLE_REFUSED set
      if (now[4][0] != 0) fx_report::error($sformatf("round %0d: RING_CTRL.ENABLE reads 1 after a write of 1 while ACTIVE", round));
      if (!now[5][2]) fx_report::error($sformatf("round %0d: RING_STATUS.ENABLE_REFUSED not set (0x%0h)", round, now[5]));
      if (now[1] != was[1]) fx_report::error($sformatf("round %0d: SQ_TAIL moved from %0d to %0d", round, was[1], now[1]));
      if (now[2] != was[2]) fx_report::error($sformatf("round %0d: CQ_HEAD moved from %0d to %0d", round, was[2], now[2]));
      if (now[0] != was[0]) fx_report::error($sformatf("round %0d: SQ_HEAD moved from %0d to %0d", round, was[0], now[0]));
      if (now[3] < was[3]) fx_report::error($sformatf("round %0d: CQ_TAIL went back from %0d to %0d", round, was[3], now[3]));

      // The ring's commands would now complete into the wrong slots, so stop here
      if (fx_report::errors != 0) return;

      // Every command completes once into the ring as it was
      env.mem.read_latency = 4;
      env.mem.read_jitter = 3;
      wait_done(agent, 40000, $sformatf("round %0d", round));
      env.wait_idle();
      env.cycles(50);
      env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), status);
      if (status[1]) fx_report::error($sformatf("round %0d: ring 0 still ACTIVE once idle", round));
      if (!status[2]) fx_report::error($sformatf("round %0d: ENABLE_REFUSED cleared without an accepted enable", round));
      env.sb.replay();

      // The enable is taken once the ring is at rest, which clears the bit
      agent.setup();
      env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), status);
      if (status[2]) fx_report::error($sformatf("round %0d: ENABLE_REFUSED still set after an accepted enable", round));
      env.expect_reg(fx_regs::ring(0, fx_regs::RingCtrl), 1, 1, "RING_CTRL.ENABLE after the accepted enable");
      env.expect_reg(fx_regs::ring(0, fx_regs::SqHead), 0, '1, "SQ_HEAD after the accepted enable");
      env.expect_reg(fx_regs::ring(0, fx_regs::CqTail), 0, '1, "CQ_TAIL after the accepted enable");
      for (int i = 0; i < 4; i++) agent.push(env.lookup(5));
      wait_done(agent, 40000, $sformatf("round %0d after the accepted enable", round));
      env.wait_idle();
      env.sb.replay();
    end

    // A refused enable, then reset clears the bit
    env.mem.read_latency = 600;
    env.mem.read_jitter = 0;
    for (int i = 0; i < 4; i++) agent.push(env.lookup(5));
    while (agent.to_post.size() != 0) env.cycles(1);
    env.cycles(900);
    env.drv.write(fx_regs::ring(0, fx_regs::RingCtrl), 0);
    env.drv.write(fx_regs::ring(0, fx_regs::RingCtrl), 1);
    env.stop_agents();
    env.mem.read_latency = 4;
    env.mem.read_jitter = 3;
    reset_with_access(1, 0, "after a refused enable");
    forget_traffic();
    env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), status);
    if (status[2:0] != 0) fx_report::error($sformatf("RING_STATUS 0x%0h after reset, expected 0", status));
  endtask
endclass

// Node ids freed by merges and cached as dead nodes, then taken by a UNION
// into an empty output. Every lookup of the output must see the new nodes.
class fx_test_set_reuse_freed extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 300;
  endfunction

  task body();
    fx_tree_image doomed_img;
    bit [31:0] bump_before, bump_after, depth;
    int unsigned merges = 0;
    key_t out_keys[$];
    bit cached[bit [31:0]];
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 12;
    env.builder.root_children_max = 12;
    env.build(1, 2);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.builder.leaf_fills = '{20, 20};
    env.build(2, 2);
    env.builder.leaf_fills.delete();
    env.build(3, 0);
    env.hand_in_built();
    doomed_img = env.builder.images[1];

    // No never-used ids, so the output can only take freed ones
    env.set_pool_size(env.builder.bump);
    env.balance = 1;
    env.enable_rings();

    // Every node of tree 1 cached, then one key out of every third leaf. Its
    // neighbours stay at minimum fill, so each delete merges.
    foreach (doomed_img.levels[0][i]) post(cmd(OpSearch, 1, doomed_img.levels[0][i].keys[3]));
    settle_latch();
    for (int i = 0; i < 12; i += 3) begin
      post(cmd(OpDelete, 1, doomed_img.levels[0][i].keys[5]));
      merges++;
    end
    foreach (doomed_img.levels[0][i]) post(cmd(OpSearch, 1, doomed_img.levels[0][i].keys[7]));
    env.drain();
    env.refresh_keys();
    wait_limbo_empty("after the merges");
    env.read_reg(fx_regs::StackDepth, depth);
    env.read_reg(fx_regs::Bump, bump_before);
    $display("%0d deletes that merge, STACK_DEPTH %0d, BUMP %0d", merges, depth, bump_before);
    env.model.free_nodes = depth;

    // Ids of tree 1 that the engine had read, and so held in the cache
    foreach (doomed_img.levels[l, i])
      if (env.mem.reads_of(doomed_img.levels[l][i].id) != 0) cached[doomed_img.levels[l][i].id] = 1;

    // 40 keys make an output of three or four nodes
    push(0, set_cmd(OpUnion, 2, 3, 4));
    env.drain();
    env.refresh_keys();
    out_keys = env.key_list[4];
    env.read_reg(fx_regs::Bump, bump_after);
    if (bump_after != bump_before) fx_report::error($sformatf("BUMP moved from %0d to %0d with no never-used ids", bump_before, bump_after));
    if (out_keys.size() != 40) fx_report::error($sformatf("output holds %0d keys, expected 40", out_keys.size()));

    // Lookups of the output before anything else touches the cache
    foreach (out_keys[i]) begin
      post(cmd(OpSearch, 4, out_keys[i]));
      post(cmd(OpSucc, 4, out_keys[i]));
    end
    post(cmd(OpMin, 4, 0));
    post(cmd(OpMax, 4, 0));
    post(cmd(OpCount, 4, 0, '1));
    post(scan_cmd(4, 0, '1, 40));
    repeat (40) post(env.lookup(4));
    settle_latch();

    // The output's nodes from the flushed image
    begin
      bit [31:0] root, info, ids[$];
      int unsigned reused = 0;
      env.drv.write(fx_regs::TreeSel, 4);
      env.read_reg(fx_regs::TreeRoot, root);
      env.read_reg(fx_regs::TreeInfo, info);
      ids.push_back(root);
      if (info[3:0] == 2) begin
        fx_node_t n = env.mem.read_block(env.mem.pool_base + 512 * root, 16);
        for (int e = 0; e < n.header.fill; e++) begin
          fx_child_t child = n.entries[e].value;
          ids.push_back(child.id);
        end
      end
      foreach (ids[i]) if (cached.exists(ids[i])) reused++;
      $display("output tree: height %0d, %0d nodes, %0d of them freed ids the engine had cached", info[3:0],
               ids.size(), reused);
      if (reused == 0) fx_report::error("the UNION took no id that the engine had cached before");
    end

    // The output takes edits too
    env.model.free_nodes = -1;
    for (int i = 0; i < 10; i++) post(cmd(OpDelete, 4, out_keys[3 * i]));
    repeat (40) post(env.lookup(4));
    settle_latch();
    min_commands = pushed;
  endtask
endclass

// Every legal pair of opcode and status at least once
class fx_test_status_cover extends fx_latch_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 51;
  endfunction

  task body();
    bit [7:0] all_ops[12] = '{OpSearch, OpInsert, OpDelete, OpPred, OpSucc, OpMin, OpMax, OpCount, OpScan,
                              OpUnion, OpIntersect, OpDifference};
    bit [7:0] set_ops[3] = '{OpUnion, OpIntersect, OpDifference};
    bit [7:0] point_ops[8] = '{OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount, OpInsert, OpDelete};
    fx_tree_image healthy, failing, full_img;
    fx_node leaf;
    bit [31:0] bump, depth, limbo;
    int unsigned missing;

    // Tree 0 healthy, 1 empty, 2 a second input, 3 with a failing root, 10 full to the root
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 3;
    env.builder.root_children_max = 3;
    env.builder.leaf_fills = '{20, 20, 20};
    env.build(0, 2);
    env.builder.leaf_fills.delete();
    env.build(1, 0);
    env.build(2, 2);
    env.build(3, 2);
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = 30;
    env.builder.root_children_max = 30;
    env.build(10, 2);
    env.hand_in_built();
    healthy = env.builder.images[0];
    failing = env.builder.images[3];
    full_img = env.builder.images[10];

    // Every read of tree 3's root answers with an error
    node_error(failing.levels[1][0]);
    env.enable_rings();

    // OK and NOT_FOUND
    leaf = healthy.levels[0][1];
    post(cmd(OpSearch, 0, leaf.keys[2]));
    post(cmd(OpSearch, 0, fresh_key(0, leaf)));
    post(cmd(OpPred, 0, leaf.keys[2]));
    post(cmd(OpPred, 0, healthy.levels[0][0].keys[0]));
    post(cmd(OpSucc, 0, leaf.keys[2]));
    post(cmd(OpSucc, 0, last_key(healthy.levels[0][2])));
    post(cmd(OpMin, 0, 0));
    post(cmd(OpMin, 1, 0));
    post(cmd(OpMax, 0, 0));
    post(cmd(OpMax, 1, 0));
    post(cmd(OpCount, 0, 0, '1));
    post(scan_cmd(0, leaf.keys[0], last_key(leaf), 30));
    settle_latch();
    push(0, insert_into(0, leaf));
    push(0, cmd(OpDelete, 0, leaf.keys[4]));
    push(0, cmd(OpDelete, 0, fresh_key(0, leaf)));
    foreach (set_ops[i]) push(1, set_cmd(set_ops[i], 0, set_ops[i] == OpIntersect ? 0 : 2, 20 + i));
    settle_latch();

    // OUTPUT_NOT_EMPTY into the outputs just filled
    foreach (set_ops[i]) push(1, set_cmd(set_ops[i], 0, 2, 20 + i));

    // INVALID for every opcode, and an unknown one
    foreach (all_ops[i]) begin
      fx_cmd c = cmd(all_ops[i], 64 + $urandom_range(191), 0);
      c.desc.tree_b = 0;
      c.desc.tree_out = 30;
      push(2, c);
    end
    for (int i = 0; i < 2; i++) begin
      fx_cmd c = cmd(OpSearch, 0, 0);
      c.desc.opcode = i ? 8'h0d + $urandom_range(200) : 8'h00;
      push(2, c);
    end

    // MEM_ERROR from the failing root
    foreach (point_ops[i]) begin
      fx_cmd c = cmd(point_ops[i], 3, failing.levels[0][0].keys[1], '1);
      c.expect_error = 1;
      push(3, c);
    end
    push(3, scan_cmd(3, 0, '1, 30));
    foreach (set_ops[i]) push(3, set_cmd(set_ops[i], 3, 0, 30 + i));
    settle_latch();

    // NO_SPACE with a known pool: two free nodes, a full path needing three,
    // and set outputs needing at least three
    env.wait_idle();
    env.read_reg(fx_regs::Bump, bump);
    env.read_reg(fx_regs::StackDepth, depth);
    env.read_reg(fx_regs::LimboCount, limbo);
    if (limbo != 0) fx_report::error($sformatf("LIMBO_COUNT %0d before the NO_SPACE phase", limbo));
    env.set_pool_size(bump + 2);
    env.model.free_nodes = 2 + depth;
    env.model.shapes[10] = full_img;
    push(4, insert_into(10, full_img.levels[0][7]));
    foreach (set_ops[i]) push(4, set_cmd(set_ops[i], 10, set_ops[i] == OpDifference ? 1 : 10, 40 + i));
    settle_latch();

    missing = env.sb.legal_pairs_missing();
    $display("legal opcode and status pairs hit: %0d of %0d", fx_scoreboard::LegalPairs - missing,
             fx_scoreboard::LegalPairs);
    if (missing != 0) fx_report::error($sformatf("%0d legal opcode and status pairs were not hit", missing));
    min_commands = pushed;
  endtask
endclass
