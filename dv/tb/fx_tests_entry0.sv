// Leftmost internal nodes that hold the tree's first key in entry 0

// Trees of heights 2 and 3 are handed in with the tree's first key in entry 0
// of every leftmost internal node and random bytes under every infinity flag.
// INSERTs below that key split the leftmost leaf, and DELETEs just above it
// and then below it make the leftmost leaves borrow and merge, so separators
// fall below the old first key. Every command must complete as on a
// well-formed tree with the same keys, and the trees must stay well-formed.
class fx_test_entry0_first_key extends fx_fence_test;
  localparam int unsigned NumInputs = 8;

  int unsigned inputs[$];
  key_t old_first[NumTrees];
  key_t added[NumTrees][$];
  key_t above[NumTrees][$];
  int unsigned built_height[NumTrees];

  // Leftmost level-1 node at the last look, and what its changes showed
  bit [31:0] last_id[NumTrees];
  int unsigned last_fill[NumTrees];
  key_t last_separator[NumTrees];
  bit split_seen[NumTrees];
  bit borrow_seen[NumTrees];
  bit merge_seen[NumTrees];
  bit below_seen[NumTrees];

  function new(fx_env env);
    super.new(env);
    min_commands = 2000;
    foreach (last_id[t]) last_id[t] = NodeNone;
  endfunction

  // Bytes for a fence under an infinity flag
  function key_t junk(int unsigned tree);
    key_t keys[$] = env.key_list[tree];
    case ($urandom_range(5))
      0: return keys[0];
      1: return keys[keys.size() / 2];
      2: return keys[keys.size() - 1];
      3: return '1;
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // The first key into entry 0 of every leftmost internal node, and new
  // bytes under every set flag
  function void rewrite(int unsigned tree);
    fx_tree_image img = env.builder.images[tree];
    foreach (img.levels[l, i]) begin
      fx_node n = img.levels[l][i];
      fx_node_t raw = node_at(n.id);
      if (!n.low_inf && !n.high_inf) continue;
      if (n.low_inf) begin
        raw.header.low_fence = junk(tree);
        if (l > 0) raw.entries[0].key = old_first[tree];
      end
      if (n.high_inf) raw.header.high_fence = junk(tree);
      node_put(n.id, raw);
    end
  endfunction

  function void shuffle_keys(ref key_t keys[$]);
    for (int i = keys.size() - 1; i > 0; i--) begin
      int unsigned j = $urandom_range(i);
      key_t k = keys[i];
      keys[i] = keys[j];
      keys[j] = k;
    end
  endfunction

  // Distinct keys below the first key, with 0 and the key just below it on
  // every other tree
  function void plan_inserts(int unsigned tree, int unsigned count, bit edges);
    key_t first = old_first[tree];
    bit taken[key_t];
    if (first < 1000) $fatal(1, "tree %0d: first key 0x%016h leaves no room below it", tree, first);
    if (edges) begin
      taken[0] = 1;
      taken[first - 1] = 1;
    end
    while (taken.num() < count) taken[{$urandom, $urandom} % first] = 1;
    added[tree].delete();
    foreach (taken[k]) added[tree].push_back(k);
    shuffle_keys(added[tree]);
  endfunction

  // Lookups around the old first key, at the ends and at keys added below it
  function void readers(int unsigned t);
    key_t keys[$] = env.key_list[t];
    key_t first = old_first[t];
    key_t probes[$] = '{0, 1, first - 1, first, first + 1, keys[0], keys[0] + 1, keys[keys.size() - 1], '1};
    for (int i = 0; i < 4 && i < added[t].size(); i++) begin
      probes.push_back(added[t][i]);
      probes.push_back(added[t][i] + 1);
    end
    foreach (keys[i])
      if (keys[i] > first && probes.size() < 24) begin
        probes.push_back(keys[i]);
        probes.push_back(keys[i] - 1);
      end
    probes.push_back({$urandom, $urandom} % first);
    foreach (probes[i]) begin
      post(cmd(OpSearch, t, probes[i]));
      post(cmd(OpPred, t, probes[i]));
      post(cmd(OpSucc, t, probes[i]));
      post(cmd(OpCount, t, 0, probes[i]));
      post(cmd(OpCount, t, probes[i], '1));
    end
    post(cmd(OpMin, t, {$urandom, $urandom}));
    post(cmd(OpMax, t, {$urandom, $urandom}));
    post(cmd(OpCount, t, 0, '1));
    post(scan_cmd(t, 0, '1, 600));
    post(scan_cmd(t, 0, '1, 20));
    post(scan_cmd(t, 0, first, 600));
    repeat (10) post(env.lookup(t));
  endfunction

  // Fails on any MEM_ERROR since the last call
  function void no_mem_errors(string when);
    int unsigned errors = 0;
    foreach (sent[i])
      if (sent[i].done && sent[i].cpl.status == StatusMemError) begin
        if (errors++ < 5) fx_report::error($sformatf("%s: MEM_ERROR on a well-formed tree: %s", when, sent[i].sprint()));
      end
    if (errors != 0) fx_report::error($sformatf("%s: %0d commands completed MEM_ERROR", when, errors));
    sent.delete();
  endfunction

  // Entry 0 of each leftmost internal node must be the key handed in or 0.
  // Between two looks at the leftmost level-1 node, only DELETEs ran or only
  // INSERTs, so a changed entry 1 at the same fill is a borrow between child
  // 0 and child 1, a lower fill a merge and a higher one a split.
  task observe(int unsigned t, string when);
    bit [31:0] root, info, csn, id;
    int unsigned height;
    fx_node_t n;
    fx_child_t child;
    tree_entry(t, root, info, csn);
    height = info[3:0];
    if (height < 2) begin
      $display("%s: tree %0d has height %0d", when, t, height);
      last_id[t] = NodeNone;
      return;
    end
    id = root;
    for (int level = height - 1; level >= 1; level--) begin
      n = node_at(id);
      if (n.entries[0].key != 0 && n.entries[0].key != old_first[t])
        fx_report::error($sformatf("%s: tree %0d node %0d at level %0d holds 0x%016h in entry 0, expected 0 or 0x%016h",
                                   when, t, id, level, n.entries[0].key, old_first[t]));
      if (level > 1) begin
        child = n.entries[0].value;
        id = child.id;
      end
    end

    if (id == last_id[t]) begin
      if (n.header.fill > last_fill[t]) split_seen[t] = 1;
      if (n.header.fill < last_fill[t]) merge_seen[t] = 1;
      if (n.header.fill == last_fill[t] && n.entries[1].key != last_separator[t]) borrow_seen[t] = 1;
    end
    if (n.entries[1].key < old_first[t]) below_seen[t] = 1;
    $display("%s: tree %0d height %0d, leftmost level-1 node %0d fill %0d entry 0 0x%016h entry 1 0x%016h, old first key 0x%016h",
             when, t, height, id, n.header.fill, n.entries[0].key, n.entries[1].key, old_first[t]);
    last_id[t] = id;
    last_fill[t] = n.header.fill;
    last_separator[t] = n.entries[1].key;
  endtask

  task phase_end(string when);
    settle();
    no_mem_errors(when);
    expect_tree_fault(0, when);
    foreach (inputs[i]) observe(inputs[i], when);
  endtask

  // Posts opcode with each tree's keys from index first on, one round across
  // the trees at a time and a lookup every fourth round. The trees are
  // checked after every batch of rounds.
  task updates(bit [7:0] opcode, ref key_t keys[NumTrees][$], input int unsigned first, int unsigned batch,
               string when);
    int unsigned most = 0;
    foreach (inputs[i]) if (keys[inputs[i]].size() > most) most = keys[inputs[i]].size();
    for (int r = first; r < most; r += batch) begin
      for (int b = r; b < r + batch && b < most; b++)
        foreach (inputs[i]) begin
          int unsigned t = inputs[i];
          if (b < keys[t].size()) post(cmd(opcode, t, keys[t][b]));
          if (b % 4 == 0) post(env.lookup(t));
        end
      phase_end($sformatf("%s, rounds %0d to %0d", when, r, (r + batch < most ? r + batch : most) - 1));
    end
  endtask

  task body();
    int unsigned leaf0_fill[4] = '{30, 22, 15, 28};
    int unsigned insert_lo[4] = '{15, 22, 30, 38};
    int unsigned insert_hi[4] = '{18, 27, 35, 40};
    int unsigned above_count[4] = '{20, 30, 16, 25};

    // Trees 1 to 4 of height 2, 5 to 8 of height 3. The leftmost leaf has a
    // chosen fill and its right neighbour the minimum.
    for (int i = 0; i < NumInputs; i++) begin
      int unsigned t = 1 + i;
      built_height[t] = (i < 4) ? 2 : 3;
      env.builder.root_children_min = (i < 4) ? 4 : 2;
      env.builder.root_children_max = (i < 4) ? 6 : 3;
      env.builder.leaf_fills = '{leaf0_fill[i % 4], MinFill};
      env.builder.inner_fills.delete();
      if (i >= 4 && i % 2 == 0) env.builder.inner_fills = '{MinFill};
      env.build(t, built_height[t]);
      env.builder.leaf_fills.delete();
      env.builder.inner_fills.delete();
      inputs.push_back(t);
      old_first[t] = env.key_list[t][0];
      plan_inserts(t, $urandom_range(insert_hi[i % 4], insert_lo[i % 4]), i % 2);
      above[t].delete();
      for (int k = 0; k < above_count[i % 4]; k++) above[t].push_back(env.key_list[t][k]);
      shuffle_keys(above[t]);
      rewrite(t);
    end
    env.hand_in_built();
    env.enable_rings();

    // As handed in
    foreach (inputs[i]) readers(inputs[i]);
    phase_end("trees as handed in");

    // INSERTs below the first key, beside a few lookups
    updates(OpInsert, added, 0, 40, "INSERTs below the first key");
    foreach (inputs[i]) readers(inputs[i]);
    phase_end("reads after the INSERTs");

    // DELETEs of the old first key and the keys just above it, then of all
    // but three of the keys added below, in batches of four rounds
    updates(OpDelete, above, 0, 4, "DELETEs just above the old first key");
    foreach (inputs[i]) readers(inputs[i]);
    phase_end("reads after the DELETEs above");
    foreach (inputs[i]) shuffle_keys(added[inputs[i]]);
    updates(OpDelete, added, 3, 4, "DELETEs below the old first key");
    foreach (inputs[i]) readers(inputs[i]);
    phase_end("reads after the DELETEs below");

    // Each height must have split the leftmost leaf, borrowed and merged
    // there and put a separator below the old first key
    for (int h = 2; h <= 3; h++) begin
      bit split = 0, borrow = 0, merge = 0, below = 0;
      foreach (inputs[i]) begin
        int unsigned t = inputs[i];
        if (built_height[t] != h) continue;
        split |= split_seen[t];
        borrow |= borrow_seen[t];
        merge |= merge_seen[t];
        below |= below_seen[t];
        $display("tree %0d height %0d: split %0b, borrow %0b, merge %0b, separator below the old first key %0b",
                 t, h, split_seen[t], borrow_seen[t], merge_seen[t], below_seen[t]);
      end
      if (!split) fx_report::error($sformatf("no tree of height %0d split its leftmost leaf", h));
      if (!borrow) fx_report::error($sformatf("no tree of height %0d had a borrow between child 0 and child 1 of its leftmost level-1 node", h));
      if (!merge) fx_report::error($sformatf("no tree of height %0d had a merge under its leftmost level-1 node", h));
      if (!below) fx_report::error($sformatf("no tree of height %0d had a separator below its old first key", h));
    end
    min_commands = posted;
  endtask
endclass
