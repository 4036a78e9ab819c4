// Infinity flags with arbitrary fence bytes, and lookups that reach their leaf by a right link

class fx_fence_test extends fx_fault_test;
  int unsigned posted;
  fx_cmd sent[$];

  function new(fx_env env);
    super.new(env);
  endfunction

  function void post(fx_cmd c, bit [7:0] mask = 8'hff);
    post_any(c, mask);
    sent.push_back(c);
    posted++;
  endfunction

  // MEM_ERROR completions by tree and opcode since the last call
  function void report_mem_errors(string when);
    int unsigned count[int unsigned][bit [7:0]];
    foreach (sent[i])
      if (sent[i].done && sent[i].cpl.status == StatusMemError) count[sent[i].desc.tree_a][sent[i].desc.opcode]++;
    foreach (count[t, op]) $display("%s: tree %0d opcode 0x%02h completed MEM_ERROR %0d times", when, t, op, count[t][op]);
    if (count.num() == 0) $display("%s: no MEM_ERROR completion", when);
    sent.delete();
  endfunction

  // A tree of the given sorted keys, leaf_fill keys a leaf and exact fences.
  // Each level above takes its children in as few nodes as fit, split evenly.
  function fx_tree_image build_exact(int unsigned tree, key_t keys[$], int unsigned leaf_fill);
    fx_tree_image img = new();
    fx_node levels[$][$];
    fx_node row[$];
    env.model.trees[tree].clear();

    for (int i = 0; i < keys.size(); i += leaf_fill) begin
      fx_node leaf = new(0);
      leaf.id = env.builder.new_id();
      for (int j = i; j < i + leaf_fill && j < keys.size(); j++) begin
        key_t value = {$urandom, $urandom};
        leaf.keys.push_back(keys[j]);
        leaf.vals.push_back(value);
        env.model.trees[tree].put(keys[j], value);
      end
      leaf.count = leaf.keys.size();
      row.push_back(leaf);
    end
    foreach (row[i]) begin
      row[i].low_inf = (i == 0);
      row[i].low = (i == 0) ? 0 : row[i].keys[0];
      row[i].high_inf = (i == row.size() - 1);
      row[i].high = row[i].high_inf ? '1 : row[i + 1].keys[0];
    end
    levels.push_back(row);

    // Levels above
    while (row.size() > 1) begin
      fx_node above[$];
      int unsigned groups = (row.size() + NodeEntries - 1) / NodeEntries;
      int unsigned next = 0;
      for (int g = 0; g < groups; g++) begin
        fx_node parent = new(levels.size());
        int unsigned take = row.size() / groups + ((g < row.size() % groups) ? 1 : 0);
        parent.id = env.builder.new_id();
        parent.count = 0;
        for (int c = 0; c < take; c++) begin
          fx_node child = row[next++];
          parent.children.push_back(child);
          parent.keys.push_back(child.low);
          parent.vals.push_back({child.count, child.id});
          parent.count += child.count;
        end
        parent.low = parent.children[0].low;
        parent.low_inf = parent.children[0].low_inf;
        parent.high = parent.children[take - 1].high;
        parent.high_inf = parent.children[take - 1].high_inf;
        above.push_back(parent);
      end
      row = above;
      levels.push_back(row);
    end

    img.tree = tree;
    img.height = levels.size();
    img.levels = new[img.height];
    img.root = row[0].id;
    foreach (levels[l]) begin
      foreach (levels[l][i]) begin
        if (i + 1 < levels[l].size()) levels[l][i].right = levels[l][i + 1].id;
        img.levels[l].push_back(levels[l][i]);
        env.mem.write_block(env.mem.pool_base + 512 * levels[l][i].id, fx_tree_builder::pack(levels[l][i], tree), 16);
        img.node_count++;
      end
    end
    env.builder.images[tree] = img;
    env.sb.images[tree] = img;
    env.key_list[tree] = keys;
    env.use_tree(tree);
    if (!env.tree_built[tree]) env.trees_built.push_back(tree);
    env.tree_built[tree] = 1;
    return img;
  endfunction

  // Keys from first in steps of step
  function void key_run(key_t first, int unsigned count, int unsigned step, ref key_t keys[$]);
    keys.delete();
    for (int i = 0; i < count; i++) keys.push_back(first + step * i);
  endfunction

  // Posts c on ring and waits for its completion
  task one_alone(int unsigned ring, fx_cmd c, string what);
    env.agents[ring].push(c);
    posted++;
    env.wait_agents(200000);
    $display("%s: %s", what, fx_cmd::cpl_sprint(c.cpl));
  endtask
endclass

// Trees whose infinity-flagged fences hold all ones, 0x8000000000000000, a
// key of the tree, zero or a random value. In the two trees of keys 1000 to
// 1990 the leftmost internal entries hold the first key, in the others zero. The flags alone decide, so every command must complete as
// the model says, and the trees must stay well-formed through splits and
// merges.
class fx_test_fence_inf_values extends fx_fence_test;
  localparam int unsigned Inputs = 10;
  localparam int unsigned OutBase = 13;
  int unsigned outs_empty[$];
  int unsigned next_out = OutBase;
  int unsigned skipped;

  function new(fx_env env);
    super.new(env);
    min_commands = 1000;
  endfunction

  function key_t flagged_value(int unsigned tree, int unsigned kind);
    case (kind)
      0: return '1;
      1: return 64'h8000_0000_0000_0000;
      2: return env.key_list[tree][env.key_list[tree].size() / 2];
      default: return 0;
    endcase
  endfunction

  // New bytes under every set flag of the tree, and entry 0 of each leftmost
  // internal node set to zero or to the tree's first key
  function void rewrite_flagged(int unsigned tree, key_t low_value, key_t high_value, bit first_key_entry);
    fx_tree_image img = env.builder.images[tree];
    int unsigned touched = 0;
    foreach (img.levels[l, i]) begin
      fx_node n = img.levels[l][i];
      fx_node_t raw = node_at(n.id);
      if (!n.low_inf && !n.high_inf) continue;
      if (n.low_inf) begin
        raw.header.low_fence = low_value;
        if (l > 0) raw.entries[0].key = first_key_entry ? env.key_list[tree][0] : 0;
      end
      if (n.high_inf) raw.header.high_fence = high_value;
      node_put(n.id, raw);
      touched++;
    end
    $display("tree %0d: height %0d, %0d keys from 0x%016h to 0x%016h, %0d nodes with a flag, low fence bytes 0x%016h, high fence bytes 0x%016h, leftmost entry 0 %s",
             tree, img.height, env.key_list[tree].size(), env.key_list[tree][0],
             env.key_list[tree][env.key_list[tree].size() - 1], touched, low_value, high_value,
             first_key_entry ? "the first key" : "zero");
  endfunction

  // An empty output tree, or -1 when every one has been used
  function int fresh_out();
    if (outs_empty.size() != 0) return outs_empty.pop_front();
    if (next_out >= NumTrees) return -1;
    return next_out++;
  endfunction

  function void set_op(bit [7:0] opcode, int unsigned a, int unsigned b);
    int out = fresh_out();
    if (out < 0) begin
      skipped++;
      return;
    end
    post(set_cmd(opcode, a, b, out));
  endfunction

  // Every reader on tree t, directed at the ends, the middle and the flagged values
  function void readers(int unsigned t);
    key_t keys[$] = env.key_list[t];
    key_t first = keys[0];
    key_t last = keys[keys.size() - 1];
    key_t mid = keys[keys.size() / 2];
    key_t probes[$] = '{0, 1, first, first + 1, first - 1, mid, mid + 1, last, last + 1, last - 1, '1,
                        64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff};
    post(scan_cmd(t, 0, '1, 600));
    post(scan_cmd(t, 0, '1, 5));
    post(scan_cmd(t, mid, '1, 40));
    post(scan_cmd(t, 0, mid, 600));
    post(scan_cmd(t, last, '1, 10));
    post(scan_cmd(t, first, first, 3));
    foreach (probes[i]) begin
      post(cmd(OpSearch, t, probes[i]));
      post(cmd(OpPred, t, probes[i]));
      post(cmd(OpSucc, t, probes[i]));
      post(cmd(OpCount, t, probes[i], '1));
      post(cmd(OpCount, t, 0, probes[i]));
    end
    post(cmd(OpMin, t, {$urandom, $urandom}));
    post(cmd(OpMax, t, {$urandom, $urandom}));
    repeat (20) post(env.lookup(t));
  endfunction

  // Set operations of every input with itself and with its neighbour. The
  // union of a tree with itself comes first, because outputs run short.
  function void set_ops(int unsigned inputs[$], int unsigned round);
    bit [7:0] ops[3] = '{OpUnion, OpIntersect, OpDifference};
    skipped = 0;
    foreach (inputs[i]) set_op(OpUnion, inputs[i], inputs[i]);
    foreach (inputs[i]) set_op(OpDifference, inputs[i], inputs[i]);
    foreach (inputs[i]) set_op(OpIntersect, inputs[i], inputs[i]);
    foreach (inputs[i]) set_op(ops[(i + round) % 3], inputs[i], inputs[(i + 1) % inputs.size()]);
    $display("round %0d: %0d set operations posted, %0d left out for want of an empty output tree", round,
             4 * inputs.size() - skipped, skipped);
  endfunction

  // Outputs left empty go back for later rounds
  function void collect_empty_outputs();
    for (int t = OutBase; t < next_out; t++)
      if (env.model.trees[t].size() == 0 && !(t inside {outs_empty})) outs_empty.push_back(t);
  endfunction

  // New keys below the first key and above the last, and deletes of the
  // first keys, so the leftmost and rightmost leaves split and merge. Trees
  // whose leftmost entry 0 holds the first key take no new key below it,
  // because a split there would put a separator below that entry.
  function void updates(int unsigned t, bit below = 1);
    key_t keys[$] = env.key_list[t];
    key_t first = keys[0];
    key_t last = keys[keys.size() - 1];
    bit planned[key_t];
    for (int i = 0; i < 45 && below; i++) begin
      key_t k = (first > 1) ? {$urandom, $urandom} % first : 0;
      if (first <= 1 || planned.exists(k)) continue;
      planned[k] = 1;
      post(cmd(OpInsert, t, k));
    end
    for (int i = 0; i < 35 && last != '1; i++) begin
      key_t k = last + 1 + ({$urandom, $urandom} % ('1 - last));
      if (planned.exists(k)) continue;
      planned[k] = 1;
      post(cmd(OpInsert, t, k));
    end
    for (int i = 1; i < 40 && i < keys.size() - 1; i++) post(cmd(OpDelete, t, keys[i]));
    for (int i = 0; i < 10 && i < keys.size() - 41; i++) post(cmd(OpDelete, t, keys[keys.size() - 2 - i]));
  endfunction

  task body();
    key_t exact[$];
    int unsigned inputs[$];

    // Trees 1 to 8 from the builder at heights 2 and 3, trees 9 and 10 with
    // keys 1000 to 1990 in four leaves
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 4;
    for (int i = 0; i < 8; i++) begin
      env.build(1 + i, (i < 4) ? 2 : 3);
      inputs.push_back(1 + i);
    end
    key_run(1000, 100, 10, exact);
    void'(build_exact(9, exact, 25));
    void'(build_exact(10, exact, 25));
    inputs.push_back(9);
    inputs.push_back(10);
    env.build(11, 2);
    env.build(12, 3);
    inputs.push_back(11);
    inputs.push_back(12);
    for (int i = 0; i < 8; i++)
      rewrite_flagged(1 + i, flagged_value(1 + i, i % 4), flagged_value(1 + i, (i + 1) % 4), 0);
    rewrite_flagged(9, '1, '1, 1);
    rewrite_flagged(10, 1500, 1500, 1);
    rewrite_flagged(11, {$urandom, $urandom}, {$urandom, $urandom}, 0);
    rewrite_flagged(12, {$urandom, $urandom}, {$urandom, $urandom}, 0);
    env.hand_in_built();
    env.enable_rings();

    // The trees as handed in
    foreach (inputs[i]) readers(inputs[i]);
    set_ops(inputs, 0);
    settle();
    report_mem_errors("reads of the trees as handed in");
    expect_tree_fault(0, "after reads of the trees as handed in");

    // Splits and merges at both edges, then every reader again
    foreach (inputs[i]) updates(inputs[i], !(inputs[i] inside {9, 10}));
    settle();
    report_mem_errors("updates");
    collect_empty_outputs();
    foreach (inputs[i]) readers(inputs[i]);
    set_ops(inputs, 1);
    settle();
    report_mem_errors("reads after the updates");
    expect_tree_fault(0, "after splits, merges and reads");

    // Random lookups, scans and updates on every input together
    repeat (1500) begin
      int unsigned t = inputs[$urandom_range(inputs.size() - 1)];
      int unsigned pick = $urandom_range(9);
      if (pick < 4) post(env.lookup(t));
      else if (pick < 7) post(random_scan(t));
      else post(mixed(t, 60, 40));
    end
    settle();
    report_mem_errors("random traffic");
    expect_tree_fault(0, "after random traffic");
    min_commands = posted;
  endtask
endclass

// Trees with the parent entry of one leaf removed and its count added to the
// entry before, so keys of that leaf descend into its left neighbour and
// reach it by the right link. The Errors section of the interface
// specification asks every lookup there to complete as on a well-formed tree
// with the same keys and counts.
class fx_test_pred_right_link extends fx_fence_test;
  localparam int unsigned Short = 1;
  localparam int unsigned Tall = 2;
  localparam int unsigned Traffic = 3;

  // Leaf pairs of every changed entry: the leaf that lost its entry and its left neighbour
  fx_node lefts[$];
  fx_node rights[$];
  int unsigned trees[$];

  function new(fx_env env);
    super.new(env);
    min_commands = 800;
  endfunction

  // Drops the entry of leaf index (not the first child of its parent), adds
  // its count to the entry before and moves the shared fence to the middle
  // of the gap between the two leaves
  function void skip_entry(int unsigned tree, int unsigned index);
    fx_tree_image img = env.builder.images[tree];
    fx_node left = img.levels[0][index - 1];
    fx_node right = img.levels[0][index];
    fx_node parent;
    int unsigned entry;
    key_t fence = left.keys[left.keys.size() - 1] + (right.keys[0] - left.keys[left.keys.size() - 1]) / 2;
    fx_node_t raw;
    fx_child_t child;
    foreach (img.levels[1][i])
      foreach (img.levels[1][i].children[c])
        if (img.levels[1][i].children[c] == right) begin
          parent = img.levels[1][i];
          entry = c;
        end
    if (parent == null || entry == 0) $fatal(1, "leaf %0d of tree %0d is the first child of its parent", index, tree);

    raw = node_at(parent.id);
    child = raw.entries[entry - 1].value;
    child.count += right.count;
    raw.entries[entry - 1].value = child;
    for (int e = entry; e + 1 < raw.header.fill; e++) raw.entries[e] = raw.entries[e + 1];
    raw.entries[raw.header.fill - 1] = '0;
    raw.header.fill--;
    node_put(parent.id, raw);
    raw = node_at(left.id);
    raw.header.high_fence = fence;
    node_put(left.id, raw);
    raw = node_at(right.id);
    raw.header.low_fence = fence;
    node_put(right.id, raw);
    lefts.push_back(left);
    rights.push_back(right);
    trees.push_back(tree);
    $display("tree %0d: entry %0d of node %0d removed, leaf %0d (keys %0d to %0d) reached from leaf %0d (keys %0d to %0d) by its right link, fence %0d",
             tree, entry, parent.id, right.id, right.keys[0], right.keys[right.keys.size() - 1], left.id,
             left.keys[0], left.keys[left.keys.size() - 1], fence);
  endfunction

  // Lookups at every key around one changed entry and counts across it
  function void probes(int unsigned tree, fx_node left, fx_node right);
    key_t lo = left.keys[0] - 10;
    key_t hi = right.keys[right.keys.size() - 1] + 20;
    key_t fence = right.keys[0] - 5;
    for (key_t k = lo; k <= hi; k += 5) begin
      post(cmd(OpPred, tree, k));
      post(cmd(OpSucc, tree, k));
      post(cmd(OpSearch, tree, k));
    end
    post(cmd(OpCount, tree, left.keys[0], right.keys[right.keys.size() - 1]));
    post(cmd(OpCount, tree, fence, right.keys[0]));
    post(cmd(OpCount, tree, fence, fence + 1));
    post(cmd(OpCount, tree, left.keys[left.keys.size() - 1], right.keys[0]));
    post(cmd(OpCount, tree, right.keys[0], hi));
    post(cmd(OpCount, tree, right.keys[1], '1));
    post(cmd(OpCount, tree, 0, right.keys[2]));
    post(cmd(OpCount, tree, 0, '1));
    post(cmd(OpMin, tree, 0));
    post(cmd(OpMax, tree, 0));
  endfunction

  task body();
    key_t keys[$];
    int unsigned traffic_trees[$] = '{Traffic};

    // Height 2: 300 keys in ten full leaves. Height 3: 1,500 keys in 50 full
    // leaves under two nodes of 25.
    key_run(1000, 300, 10, keys);
    void'(build_exact(Short, keys, NodeEntries));
    key_run(1000, 1500, 10, keys);
    void'(build_exact(Tall, keys, NodeEntries));
    env.build(Traffic, 2);
    skip_entry(Short, 5);
    skip_entry(Tall, 5);
    skip_entry(Tall, 37);
    forget_tree(Short);
    forget_tree(Tall);
    env.hand_in_built();
    env.enable_rings();

    // PRED of the first key of the leaf reached by the right link, alone and
    // right after a SEARCH of a key in that leaf on the same ring
    foreach (rights[i]) one_alone(0, cmd(OpPred, trees[i], rights[i].keys[0]), $sformatf("PRED %0d alone on tree %0d", rights[i].keys[0], trees[i]));
    foreach (rights[i]) begin
      env.agents[1].push(cmd(OpSearch, trees[i], rights[i].keys[1]));
      one_alone(1, cmd(OpPred, trees[i], rights[i].keys[0]), $sformatf("PRED %0d after SEARCH %0d on tree %0d",
                rights[i].keys[0], rights[i].keys[1], trees[i]));
      posted++;
    end
    env.drain();

    // Every lookup around each changed entry, with traffic on another tree
    foreach (rights[i]) probes(trees[i], lefts[i], rights[i]);
    traffic(200, 8'hff, traffic_trees);
    posted += 200;
    env.drain();
    expect_tree_fault(0, "after lookups that reach a leaf by a right link");
    min_commands = posted;
  endtask
endclass
