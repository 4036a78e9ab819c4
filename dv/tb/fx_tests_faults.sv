// Node checks of scans, set operations and updates on trees that break the hand-in rules

class fx_fault_test extends fx_error_test;
  function new(fx_env env);
    super.new(env);
  endfunction

  function fx_node_t node_at(bit [31:0] id);
    return env.mem.read_block(env.mem.pool_base + 512 * id, 16);
  endfunction

  function void node_put(bit [31:0] id, fx_node_t n);
    env.mem.write_block(env.mem.pool_base + 512 * id, n, 16);
  endfunction

  // A one-leaf tree of the given keys, written and registered as env.build does
  function void leaf_tree(int unsigned tree, key_t keys[$]);
    fx_tree_image img = new();
    fx_node leaf = new(0);
    key_t set[key_t];
    foreach (keys[i]) set[keys[i]] = 1;
    env.model.trees[tree].clear();
    leaf.id = env.builder.new_id();
    foreach (set[k]) begin
      key_t value = {$urandom, $urandom};
      leaf.keys.push_back(k);
      leaf.vals.push_back(value);
      env.model.trees[tree].put(k, value);
    end
    leaf.count = leaf.keys.size();
    leaf.low_inf = 1;
    leaf.high_inf = 1;
    leaf.high = '1;
    img.tree = tree;
    img.height = 1;
    img.levels = new[1];
    img.levels[0].push_back(leaf);
    img.root = leaf.id;
    img.node_count = 1;
    env.mem.write_block(env.mem.pool_base + 512 * leaf.id, fx_tree_builder::pack(leaf, tree), 16);
    env.builder.images[tree] = img;
    env.sb.images[tree] = img;
    env.key_list[tree] = leaf.keys;
    env.use_tree(tree);
    if (!env.tree_built[tree]) env.trees_built.push_back(tree);
    env.tree_built[tree] = 1;
  endfunction

  // Tree table entry and CSN as the engine reports them
  task tree_entry(int unsigned tree, output bit [31:0] root, output bit [31:0] info, output bit [31:0] csn);
    env.drv.write(fx_regs::TreeSel, tree);
    env.read_reg(fx_regs::TreeRoot, root);
    env.read_reg(fx_regs::TreeInfo, info);
    env.read_reg(fx_regs::TreeCsn, csn);
  endtask

  task expect_tree_fault(bit set, string when);
    bit [31:0] status;
    env.read_reg(fx_regs::Status, status);
    $display("%s: STATUS 0x%02h", when, status[4:0]);
    if (status[4] != set)
      fx_report::error($sformatf("STATUS.TREE_FAULT %0b %s, expected %0b", status[4], when, set));
    if (status[1]) fx_report::error($sformatf("STATUS.FATAL set %s", when));
  endtask

  task clear_tree_fault();
    env.drv.write(fx_regs::Status, 32'h10);
    env.expect_reg(fx_regs::Status, 0, 32'h10, "TREE_FAULT cleared by writing 1");
  endtask
endclass

// SCAN and set operations on trees that each break one hand-in rule, with
// starts and bounds that reach the faulty node or stop short of it. The test
// name starts with tree_fault, which clears the search checker's reader-race
// assertion, because PRED, SUCC and COUNT restart on these trees.
class fx_test_scan_fault extends fx_fault_test;
  typedef enum int {
    FaultCycle, FaultOtherTreeLink, FaultLevel, FaultDead, FaultFenceChain, FaultSkipLink, FaultKeyOrder,
    FaultKeyOutside, FaultFillZero, FaultFillOver, FaultPlusInf, FaultNoneLink, FaultOtherTreeChild
  } fault_e;
  localparam int unsigned NumFaults = 13;

  // Faulty trees 1 to 13, a healthy donor of foreign leaves, one small input
  // per faulty tree that holds keys of its first two leaves, a large healthy
  // input, two trees of healthy traffic and outputs from 31 up
  localparam int unsigned Donor = 14;
  localparam int unsigned SmallBase = 15;
  localparam int unsigned Large = 28;
  localparam int unsigned TrafficA = 29;
  localparam int unsigned TrafficB = 30;
  localparam int unsigned OutBase = 31;

  // A tree with a dead leaf whose left neighbour answers reads with an error
  localparam int unsigned Mixed = 63;
  int unsigned mixed_leaf;

  fx_image_walker walker = new();
  int unsigned fault_leaf[NumFaults];

  // Faults whose trees take commands that reach them (+FAULTS=<mask>), to
  // look at one fault at a time
  bit [NumFaults-1:0] reach = '1;
  int unsigned outs[$];
  int unsigned posted;

  function new(fx_env env);
    super.new(env);
  endfunction

  static function string fault_name(int kind);
    fault_e f = fault_e'(kind);
    return f.name();
  endfunction

  static function int unsigned tree_of(fault_e kind);
    return 1 + int'(kind);
  endfunction

  function fx_node leaf_of(fault_e kind, int unsigned index);
    return env.builder.images[tree_of(kind)].levels[0][index];
  endfunction

  // Parent of a leaf in the builder's image
  function fx_node parent_of(fx_tree_image img, fx_node leaf);
    foreach (img.levels[1][i])
      foreach (img.levels[1][i].children[c])
        if (img.levels[1][i].children[c] == leaf) return img.levels[1][i];
    return null;
  endfunction

  function void break_tree(fault_e kind);
    fx_tree_image img = env.builder.images[tree_of(kind)];
    fx_tree_image donor = env.builder.images[Donor];
    int unsigned k = fault_leaf[kind];
    fx_node leaf = img.levels[0][k];
    fx_node_t n = node_at(leaf.id);
    fx_node_t left = node_at(img.levels[0][k - 1].id);
    case (kind)
      FaultCycle: n.header.right = img.levels[0][k - 2].id;
      FaultOtherTreeLink: left.header.right = donor.levels[0][$urandom_range(donor.levels[0].size() - 1)].id;
      FaultLevel: n.header.level = 1;
      FaultDead: n.header.flags.dead = 1;
      FaultFenceChain: n.header.low_fence = n.header.low_fence - 1;
      FaultSkipLink: left.header.right = img.levels[0][k + 1].id;
      FaultKeyOrder: begin
        int unsigned p = n.header.fill / 2;
        fx_entry_t e = n.entries[p];
        n.entries[p] = n.entries[p + 1];
        n.entries[p + 1] = e;
      end
      FaultKeyOutside: n.entries[n.header.fill - 1].key = n.header.high_fence;
      FaultFillZero: n.header.fill = 0;
      FaultFillOver: n.header.fill = $urandom_range(255, NodeEntries + 1);
      FaultPlusInf: n.header.flags.high_inf = 1;
      FaultNoneLink: n.header.right = NodeNone;
      FaultOtherTreeChild: begin
        fx_node parent = parent_of(img, leaf);
        fx_node_t p = node_at(parent.id);
        foreach (parent.children[c])
          if (parent.children[c] == leaf)
            p.entries[c].value[31:0] = donor.levels[0][$urandom_range(donor.levels[0].size() - 1)].id;
        node_put(parent.id, p);
      end
    endcase
    node_put(leaf.id, n);
    node_put(img.levels[0][k - 1].id, left);
  endfunction

  // Keys of a leaf of the builder's image, strictly inside it
  function key_t inner_key(fx_node leaf);
    return leaf.keys[$urandom_range(leaf.keys.size() - 2, 1)];
  endfunction

  function fx_input input_of(int unsigned tree, key_t from, bit leftmost = 0);
    return env.sb.input_of(tree, from, leftmost);
  endfunction

  // Whether the command's reads, with one leaf read ahead, stay clear of
  // every node that fails its checks, and whether it must fail
  function bit quiet(fx_cmd c, output bit fails);
    key_t pairs[$], out_keys[$], out_vals[$];
    longint unsigned looked_a, looked_b;
    fx_input a, b;
    if (c.desc.opcode == OpScan) begin
      a = input_of(c.desc.tree_a, c.desc.key);
      fails = fx_merge::scan(c.desc.key, c.desc.upper_key, c.desc.max_count, a, pairs, looked_a);
      return !fails && !a.near_fault(looked_a);
    end
    a = input_of(c.desc.tree_a, 0, 1);
    b = input_of(c.desc.tree_b, 0, 1);
    fails = fx_merge::set_op(c.desc.opcode, a, b, out_keys, out_vals, looked_a, looked_b);
    return !fails && !a.near_fault(looked_a) && !b.near_fault(looked_b);
  endfunction

  // A scan of a faulty tree from a random leaf, ending in the same leaf, a
  // few leaves on, at the top of the key range or by its count
  function fx_cmd fault_scan(fault_e kind);
    fx_tree_image img = env.builder.images[tree_of(kind)];
    int unsigned leaves = img.levels[0].size();
    int unsigned first = $urandom_range(leaves - 1);
    int unsigned end_leaf = first + $urandom_range(3);
    fx_node leaf = img.levels[0][first];
    fx_node last = img.levels[0][end_leaf < leaves ? end_leaf : leaves - 1];
    key_t lo, hi;
    bit [31:0] max_count = $urandom_range(3) == 0 ? $urandom_range(40, 1) : 600;
    case ($urandom_range(3))
      0: lo = leaf.keys[$urandom_range(leaf.keys.size() - 1)];
      1: lo = leaf.keys[$urandom_range(leaf.keys.size() - 1)] + 1;
      2: lo = leaf.low_inf ? 0 : leaf.low;
      default: lo = leaf.keys[0];
    endcase
    case ($urandom_range(3))
      0: hi = '1;
      1: hi = last.keys[last.keys.size() - 1];
      default: hi = last.keys[$urandom_range(last.keys.size() - 1)];
    endcase
    return scan_cmd(tree_of(kind), lo, hi, max_count);
  endfunction

  // A set operation that ends with the small input, or else one that reads
  // the faulty tree to its end
  function fx_cmd fault_set(fault_e kind, bit to_end);
    int unsigned f = tree_of(kind), s = SmallBase + int'(kind);
    if (outs.size() == 0) return null;
    if (!to_end)
      case ($urandom_range(2))
        0: return set_cmd(OpIntersect, f, s, outs.pop_front());
        1: return set_cmd(OpIntersect, s, f, outs.pop_front());
        default: return set_cmd(OpDifference, s, f, outs.pop_front());
      endcase
    case ($urandom_range(3))
      0: return set_cmd(OpUnion, f, Large, outs.pop_front());
      1: return set_cmd(OpDifference, f, s, outs.pop_front());
      2: return set_cmd(OpUnion, s, f, outs.pop_front());
      default: return set_cmd(OpIntersect, f, f, outs.pop_front());
    endcase
  endfunction

  // SEARCH of a key in a leaf that no fault touches, hit or miss
  function fx_cmd healthy_search(fault_e kind);
    fx_tree_image img = env.builder.images[tree_of(kind)];
    int unsigned k = fault_leaf[kind];
    int unsigned index;
    fx_node leaf;
    key_t key;
    do index = $urandom_range(img.levels[0].size() - 1);
    while (index + 2 >= k && index <= k + 1);
    leaf = img.levels[0][index];
    key = leaf.keys[$urandom_range(leaf.keys.size() - 2)];
    return cmd(OpSearch, tree_of(kind), $urandom_range(1) ? key : key + 1);
  endfunction

  // Outputs that are still empty
  function void refill_outputs();
    outs.delete();
    for (int t = OutBase; t < Mixed; t++) if (env.model.trees[t].size() == 0) outs.push_back(t);
  endfunction

  function void post(fx_cmd c);
    if (c == null) return;
    post_any(c);
    posted++;
  endfunction

  task body();
    fx_cmd quiet_cmds[$], near_cmds[$], loud_cmds[$];
    bit [31:0] roots[NumFaults], infos[NumFaults];
    int unsigned loud_fails = 0, quiet_count, loud_count;

    if ($value$plusargs("FAULTS=%h", reach)) fx_report::max_print = 2000;

    // Faulty trees, one rule broken in each
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillRandom;
    for (int kind = 0; kind < NumFaults; kind++) begin
      int unsigned height = (kind % 4 == 1) ? 3 : 2;
      env.builder.root_children_min = height == 2 ? 10 : 2;
      env.builder.root_children_max = height == 2 ? 10 : 2;
      env.build(tree_of(fault_e'(kind)), height);
    end
    env.builder.root_children_min = 10;
    env.builder.root_children_max = 10;
    env.build(Mixed, 2);
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 6;
    env.build(Donor, 2);
    env.build(Large, 2);
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 3;
    env.build(TrafficA, 2);
    env.build(TrafficB, 3);

    // Small inputs from the first two leaves, with keys the faulty tree lacks
    for (int kind = 0; kind < NumFaults; kind++) begin
      key_t keys[$];
      fx_node first = leaf_of(fault_e'(kind), 0), second = leaf_of(fault_e'(kind), 1);
      repeat (8) keys.push_back(first.keys[$urandom_range(first.keys.size() - 1)]);
      repeat (3) keys.push_back(second.keys[$urandom_range(second.keys.size() - 1)]);
      repeat (3) keys.push_back(first.keys[$urandom_range(first.keys.size() - 1)] + 1);
      leaf_tree(SmallBase + kind, keys);
    end
    env.hand_in_built();

    // Break the rules, then save the image that the model reads
    for (int kind = 0; kind < NumFaults; kind++) begin
      fx_tree_image img = env.builder.images[tree_of(fault_e'(kind))];
      int unsigned leaves = img.levels[0].size();
      fault_leaf[kind] = $urandom_range(leaves - 4, 5);
      break_tree(fault_e'(kind));
      walker.roots[tree_of(fault_e'(kind))] = img.root;
      walker.heights[tree_of(fault_e'(kind))] = img.height;
      foreach (img.levels[l, i]) walker.save(env.mem, env.mem.pool_base, img.levels[l][i].id);
      roots[kind] = img.root;
      infos[kind] = img.height | (1 << 8);
      forget_tree(tree_of(fault_e'(kind)));
      env.sb.images[tree_of(fault_e'(kind))] = null;
      $display("tree %0d: %s at leaf %0d of %0d (node %0d)", tree_of(fault_e'(kind)), fault_name(kind),
               fault_leaf[kind], leaves, img.levels[0][fault_leaf[kind]].id);
    end
    begin
      fx_tree_image img = env.builder.images[Donor];
      foreach (img.levels[l, i]) walker.save(env.mem, env.mem.pool_base, img.levels[l][i].id);
    end
    begin
      fx_tree_image img = env.builder.images[Mixed];
      fx_node_t n;
      mixed_leaf = $urandom_range(6, 5);
      n = node_at(img.levels[0][mixed_leaf].id);
      n.header.flags.dead = 1;
      node_put(img.levels[0][mixed_leaf].id, n);
      walker.roots[Mixed] = img.root;
      walker.heights[Mixed] = img.height;
      foreach (img.levels[l, i]) walker.save(env.mem, env.mem.pool_base, img.levels[l][i].id);
      forget_tree(Mixed);
      env.sb.images[Mixed] = null;
    end
    env.sb.walker = walker;
    refill_outputs();

    // Commands sorted by whether their reads can reach a faulty node
    for (int kind = 0; kind < NumFaults; kind++) begin
      repeat (30) begin
        fx_cmd c = fault_scan(fault_e'(kind));
        bit fails;
        if (quiet(c, fails)) quiet_cmds.push_back(c);
        else if (reach[kind] && !fails) near_cmds.push_back(c);
        else if (reach[kind]) begin
          loud_cmds.push_back(c);
          if (kind != FaultNoneLink) loud_fails++;
        end
      end
      for (int to_end = 0; to_end < 2; to_end++) begin
        fx_cmd c = fault_set(fault_e'(kind), to_end);
        bit fails;
        if (c == null) break;
        if (quiet(c, fails)) quiet_cmds.push_back(c);
        else if (reach[kind] && !fails) near_cmds.push_back(c);
        else if (reach[kind]) begin
          loud_cmds.push_back(c);
          if (kind != FaultNoneLink) loud_fails++;
        end
      end
    end
    quiet_count = quiet_cmds.size();
    loud_count = loud_cmds.size();
    $display("%0d commands stay clear of the faulty nodes, %0d may read one and must not fail, %0d must fail",
             quiet_count, near_cmds.size(), loud_count);
    if (quiet_count < 40 || (reach == '1 && loud_fails < 40))
      fx_report::error("too few commands on one side of the faults");

    // Clear of the faults: no TREE_FAULT
    env.enable_rings();
    foreach (quiet_cmds[i]) post(quiet_cmds[i]);
    for (int kind = 0; kind < NumFaults; kind++) repeat (6) post(healthy_search(fault_e'(kind)));
    repeat (300) post(mixed($urandom_range(1) ? TrafficA : TrafficB, 30, 20));
    drain_within(400000);
    expect_tree_fault(0, "after commands that stay clear of every faulty node");

    // Reading faulty nodes without needing them, which sets no TREE_FAULT
    // because no command completes MEM_ERROR
    foreach (near_cmds[i]) post(near_cmds[i]);
    repeat (100) post(mixed($urandom_range(1) ? TrafficA : TrafficB, 30, 20));
    drain_within(400000);
    expect_tree_fault(0, "after commands that may read a faulty node they do not need");

    // Failing at the faults
    foreach (loud_cmds[i]) post(loud_cmds[i]);
    repeat (300) post(mixed($urandom_range(1) ? TrafficA : TrafficB, 30, 20));
    drain_within(400000);
    expect_tree_fault(loud_fails != 0, "after commands that fail at faulty nodes");
    clear_tree_fault();

    // One rule at a time: a scan from the leaf before the fault, or from
    // the faulty leaf, that must fail, or for a plus-infinity leaf must end
    for (int kind = 0; kind < NumFaults; kind++) if (reach[kind]) begin
      fx_node left = leaf_of(fault_e'(kind), fault_leaf[kind] - 1);
      fx_node at = leaf_of(fault_e'(kind), fault_leaf[kind]);
      fx_cmd c = scan_cmd(tree_of(fault_e'(kind)), left.keys[0], '1, 600);
      bit fails;
      void'(quiet(c, fails));
      if (!fails) begin
        c = scan_cmd(tree_of(fault_e'(kind)), inner_key(at), '1, 600);
        void'(quiet(c, fails));
      end
      if (fails == (kind == FaultPlusInf))
        fx_report::error($sformatf("probe scan of %s: expected to fail %0b", fault_name(kind), fails));
      env.agents[kind % NumRings].push(c);
      posted++;
      drain_within(100000);

      // A missing right link counts as a failed read of the next leaf, and
      // the interface specification leaves open whether that is a failed check
      if (kind == FaultNoneLink) begin
        bit [31:0] status;
        env.read_reg(fx_regs::Status, status);
        $display("after one scan over %s: STATUS 0x%02h, TREE_FAULT not checked", fault_name(kind), status[4:0]);
        if (status[1]) fx_report::error("STATUS.FATAL set after a scan over a missing right link");
      end else begin
        expect_tree_fault(kind != FaultPlusInf, $sformatf("after one scan over %s", fault_name(kind)));
      end
      if (kind != FaultPlusInf) clear_tree_fault();
    end

    // Lookups and updates whose descent meets a leaf that fails the checks
    // of the Errors table, beside lookups that never reach it
    repeat (60) begin
      fault_e kinds[3] = '{FaultLevel, FaultDead, FaultOtherTreeChild};
      fault_e kind = kinds[$urandom_range(2)];
      fx_node leaf = leaf_of(kind, fault_leaf[kind]);
      key_t key = inner_key(leaf);
      fx_cmd c;
      if (!reach[kind]) continue;
      case ($urandom_range(6))
        0: c = cmd(OpSearch, tree_of(kind), key);
        1: c = cmd(OpPred, tree_of(kind), key);
        2: c = cmd(OpSucc, tree_of(kind), key);
        3: c = cmd(OpCount, tree_of(kind), leaf.keys[1], leaf.keys[leaf.keys.size() - 2]);
        4: c = cmd(OpInsert, tree_of(kind), $urandom_range(1) ? key : key + 1);
        default: c = cmd(OpDelete, tree_of(kind), key);
      endcase
      c.expect_error = 1;
      post(c);
      post(healthy_search(kind));
    end
    repeat (200) post(mixed($urandom_range(1) ? TrafficA : TrafficB, 30, 20));
    drain_within(400000);
    expect_tree_fault(reach[FaultLevel] || reach[FaultDead] || reach[FaultOtherTreeChild],
                      "after lookups and updates through faulty leaves");
    clear_tree_fault();

    // An error response ahead of a failed check: MEM_ERROR without
    // TREE_FAULT. The tree was never read, so no leaf comes from the cache.
    begin
      fx_tree_image img = env.builder.images[Mixed];
      fx_node failing = img.levels[0][mixed_leaf - 1];
      bit [47:0] base = env.mem.pool_base + 512 * failing.id;
      env.mem.add_error(base, base + 512, fx_axi_mem::KindNodeRead);
      walker.bad_reads[failing.id] = 1;
      repeat (6) begin
        fx_node first = img.levels[0][$urandom_range(mixed_leaf - 3)];
        fx_cmd c = scan_cmd(Mixed, first.keys[$urandom_range(first.keys.size() - 1)], '1, 600);
        bit fails;
        void'(quiet(c, fails));
        if (!fails) fx_report::error("a scan over the failing read was not predicted to fail");
        post(c);
      end
      drain_within(100000);
      expect_tree_fault(0, "after scans that meet an error response before the dead leaf");
      post(scan_cmd(Mixed, inner_key(img.levels[0][mixed_leaf]), '1, 600));
      drain_within(100000);
      expect_tree_fault(1, "after a scan into the dead leaf");
      clear_tree_fault();
      env.mem.clear_errors();
      $display("node %0d answered %0d reads with an error", failing.id, env.mem.reads_of(failing.id));
    end

    // Nothing of the faulty trees was written, and their table entries stand
    env.refresh_keys();
    env.check_trees();
    for (int kind = 0; kind < NumFaults; kind++) begin
      bit [31:0] root, info, csn;
      tree_entry(tree_of(fault_e'(kind)), root, info, csn);
      if (root != roots[kind] || (info & 32'h10f) != infos[kind] || csn != 0)
        fx_report::error($sformatf("tree %0d table entry root %0d info 0x%0h csn %0d, expected root %0d info 0x%0h csn 0",
                                   tree_of(fault_e'(kind)), root, info, csn, roots[kind], infos[kind]));
    end
    foreach (walker.nodes[id])
      if (node_at(id) != walker.nodes[id]) fx_report::error($sformatf("node %0d of a faulty or donor tree was written", id));
    $display("%0d commands posted", posted);
    min_commands = posted;
  endtask
endclass

// Updates whose first pass succeeds and whose second pass meets a node that
// fails its checks. A DELETE empties a leaf at minimum fill whose siblings
// fail their checks, so it cannot merge. An INSERT of a new key reaches its
// leaf in the first pass by a right link, past a parent entry whose key lies
// above the leaf's low fence. Only counts on the path may change, by at most
// 64 in the direction of the change.
class fx_test_update_fault extends fx_fault_test;
  localparam int unsigned Merge = 1;
  localparam int unsigned Traffic = 2;
  localparam int unsigned Stale = 3;

  typedef struct {
    bit [31:0] root;
    bit [31:0] info;
    bit [31:0] csn;
  } table_entry_t;

  bit do_delete;
  bit do_insert;

  function new(fx_env env, bit do_delete, bit do_insert);
    super.new(env);
    this.do_delete = do_delete;
    this.do_insert = do_insert;
    min_commands = 300;
  endfunction

  // A sibling that fails its checks in one of three ways
  function string spoil(fx_node n);
    fx_node_t raw = node_at(n.id);
    string what;
    case ($urandom_range(2))
      0: begin raw.header.flags.dead = 1; what = "dead"; end
      1: begin raw.header.level = 2; what = "level 2"; end
      default: begin raw.header.tree = Traffic; what = $sformatf("tree id %0d", Traffic); end
    endcase
    node_put(n.id, raw);
    return what;
  endfunction

  // A path node after the give-up, against the saved image: the subtree
  // count and the child count toward the key move together, by 0 to 64 in
  // the direction of the change. Everything else is unchanged.
  function void check_path_node(bit [31:0] id, fx_node_t was, int unsigned entry, int sign, string what);
    fx_node_t now = node_at(id);
    longint delta_header = longint'(now.header.count) - longint'(was.header.count);
    fx_child_t child_was = was.entries[entry].value;
    fx_child_t child_now = now.entries[entry].value;
    longint delta_entry = longint'(child_now.count) - longint'(child_was.count);
    longint moved = (sign < 0) ? -delta_header : delta_header;
    $display("%s node %0d: subtree count %0d to %0d, child count of entry %0d %0d to %0d", what, id,
             was.header.count, now.header.count, entry, child_was.count, child_now.count);
    if (delta_header != delta_entry)
      fx_report::error($sformatf("%s node %0d: subtree count moved by %0d, child count toward the key by %0d",
                                 what, id, delta_header, delta_entry));
    if (moved < 0 || moved > longint'(RestartLimit))
      fx_report::error($sformatf("%s node %0d: subtree count moved by %0d, allowed 0 to %0d", what, id,
                                 delta_header, sign * int'(RestartLimit)));
    now.header.count = was.header.count;
    child_now.count = child_was.count;
    now.entries[entry].value = child_now;
    if (now != was) fx_report::error($sformatf("%s node %0d changed beyond its counts", what, id));
  endfunction

  // After a flush: the table entry as before, and every node as saved but
  // the counts of the path nodes
  task check_given_up(int unsigned tree, table_entry_t was, fx_node_t saved[bit [31:0]],
                      bit [31:0] path[$], int unsigned entries[$], int sign, string what);
    table_entry_t after;
    tree_entry(tree, after.root, after.info, after.csn);
    if (after != was)
      fx_report::error($sformatf("%s: tree table entry root %0d info 0x%0h csn %0d, before root %0d info 0x%0h csn %0d",
                                 what, after.root, after.info, after.csn, was.root, was.info, was.csn));
    foreach (path[i]) check_path_node(path[i], saved[path[i]], entries[i], sign, what);
    foreach (saved[id])
      if (!(id inside {path}) && node_at(id) != saved[id])
        fx_report::error($sformatf("%s: node %0d off the path changed", what, id));
  endtask

  task body();
    fx_tree_image merge_img, stale_img;
    fx_node parent, leaf, stale_parent, stale_left, stale_right;
    int unsigned parent_entry, leaf_entry, stale_parent_entry, stale_entry;
    fx_node_t merge_saved[bit [31:0]], stale_saved[bit [31:0]];
    table_entry_t merge_before, stale_before;
    bit [31:0] bump_before, depth_before, available_before, limbo_before;
    key_t key, new_key;
    string spoiled_left, spoiled_right;
    fx_cmd del, ins;
    int unsigned trees[$] = '{Traffic};

    // Leaves at minimum fill under level-1 nodes that are safe for a delete,
    // and a tree whose level-1 nodes and leaves are not full
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 3;
    env.builder.root_children_max = 3;
    repeat (3 * NodeEntries) env.builder.leaf_fills.push_back(MinFill);
    env.build(Merge, 3);
    env.builder.leaf_fills.delete();
    repeat (3 * NodeEntries) env.builder.leaf_fills.push_back($urandom_range(NodeEntries - 1, MinFill));
    env.build(Stale, 3);
    env.builder.leaf_fills.delete();
    env.build(Traffic, 2);
    env.hand_in_built();

    // The DELETE: both siblings of its leaf fail their checks
    merge_img = env.builder.images[Merge];
    foreach (merge_img.levels[1][i])
      if (parent == null && merge_img.levels[1][i].children.size() > MinFill + 1) begin
        parent = merge_img.levels[1][i];
        parent_entry = i;
      end
    if (parent == null) begin
      fx_report::error("no level-1 node above minimum fill");
      return;
    end
    leaf_entry = $urandom_range(parent.children.size() - 2, 1);
    leaf = parent.children[leaf_entry];
    spoiled_left = spoil(parent.children[leaf_entry - 1]);
    spoiled_right = spoil(parent.children[leaf_entry + 1]);
    key = leaf.keys[$urandom_range(leaf.keys.size() - 1)];
    $display("DELETE of key 0x%016h in leaf %0d (entry %0d of node %0d, entry %0d of the root), siblings %0d (%s) and %0d (%s)",
             key, leaf.id, leaf_entry, parent.id, parent_entry, parent.children[leaf_entry - 1].id, spoiled_left,
             parent.children[leaf_entry + 1].id, spoiled_right);

    // The INSERT: the parent entry of a leaf moves up past the leaf's first
    // key, so that key range is routed to the leaf before, whose right link
    // leads back
    stale_img = env.builder.images[Stale];
    foreach (stale_img.levels[1][i])
      if (stale_parent == null && stale_img.levels[1][i].children.size() < NodeEntries) begin
        stale_parent = stale_img.levels[1][i];
        stale_parent_entry = i;
      end
    if (stale_parent == null) begin
      fx_report::error("no level-1 node below full fill");
      return;
    end
    stale_entry = $urandom_range(stale_parent.children.size() - 1, 1);
    stale_left = stale_parent.children[stale_entry - 1];
    stale_right = stale_parent.children[stale_entry];
    new_key = stale_right.keys[0] + 1;
    begin
      fx_node_t n = node_at(stale_parent.id);
      n.entries[stale_entry].key = stale_right.keys[2];
      node_put(stale_parent.id, n);
    end
    $display("INSERT of key 0x%016h: entry %0d of node %0d (entry %0d of the root) raised to 0x%016h, leaf %0d links to leaf %0d",
             new_key, stale_entry, stale_parent.id, stale_parent_entry, stale_right.keys[2], stale_left.id,
             stale_right.id);

    // Saved state. Neither tree goes to the tree checker.
    foreach (merge_img.levels[l, i]) merge_saved[merge_img.levels[l][i].id] = node_at(merge_img.levels[l][i].id);
    foreach (stale_img.levels[l, i]) stale_saved[stale_img.levels[l][i].id] = node_at(stale_img.levels[l][i].id);
    forget_tree(Merge);
    forget_tree(Stale);
    tree_entry(Merge, merge_before.root, merge_before.info, merge_before.csn);
    tree_entry(Stale, stale_before.root, stale_before.info, stale_before.csn);
    env.read_reg(fx_regs::Bump, bump_before);
    env.read_reg(fx_regs::StackDepth, depth_before);
    env.read_reg(fx_regs::Available, available_before);
    env.read_reg(fx_regs::LimboCount, limbo_before);

    // Lookups reach the moved range by the right link and fail no check
    env.enable_rings();
    for (int i = 0; i < 3; i++) begin
      env.agents[i].push(cmd(OpSearch, Stale, stale_right.keys[i]));
      env.agents[3 + i].push(cmd(OpSearch, Stale, stale_right.keys[i] + 1));
    end
    traffic(100, 8'hfe, trees);
    drain_within(400000);
    expect_tree_fault(0, "after lookups that reach a leaf by a right link");

    // The updates among healthy traffic
    del = cmd(OpDelete, Merge, key);
    del.expect_error = 1;
    if (do_delete) env.agents[0].push(del);
    ins = cmd(OpInsert, Stale, new_key);
    ins.may_give_up = 1;
    if (do_insert) env.agents[1].push(ins);
    traffic(200, 8'hfc, trees);
    drain_within(400000);
    $display("DELETE reads: leaf %0d %0d times, siblings %0d and %0d times", leaf.id, env.mem.reads_of(leaf.id),
             env.mem.reads_of(parent.children[leaf_entry - 1].id), env.mem.reads_of(parent.children[leaf_entry + 1].id));
    if (do_insert) $display("INSERT completed with %s", fx_cmd::cpl_sprint(ins.cpl));
    expect_tree_fault(do_delete || (do_insert && ins.cpl.status == StatusMemError), "after the updates");

    // Table, allocator and every node after a flush
    env.check_trees();
    env.expect_reg(fx_regs::Bump, bump_before, '1, "BUMP after the give-up");
    env.expect_reg(fx_regs::StackDepth, depth_before, '1, "STACK_DEPTH after the give-up");
    env.expect_reg(fx_regs::Available, available_before, '1, "AVAILABLE after the give-up");
    env.expect_reg(fx_regs::LimboCount, limbo_before, '1, "LIMBO_COUNT after the give-up");
    check_given_up(Merge, merge_before, merge_saved, '{merge_img.root, parent.id}, '{parent_entry, leaf_entry}, -1,
                   "DELETE");
    if (!do_insert || ins.cpl.status == StatusMemError)
      check_given_up(Stale, stale_before, stale_saved, '{stale_img.root, stale_parent.id},
                     '{stale_parent_entry, stale_entry - 1}, 1, "INSERT");
    else
      $display("the INSERT took the right link in its second pass too, so its give-up was not reached");

    // The DELETE's key and its neighbours are still there, and the INSERT's
    // key is there exactly when it completed OK
    clear_tree_fault();
    env.agents[1].push(cmd(OpSearch, Merge, key));
    foreach (leaf.keys[i]) env.agents[2 + i % 6].push(cmd(OpSearch, Merge, leaf.keys[i]));
    env.agents[2].push(cmd(OpSearch, Stale, new_key));
    traffic(100, 8'hfe, trees);
    drain_within(400000);
    expect_tree_fault(0, "after lookups in healthy leaves");
  endtask
endclass

// A set operation input whose right link leads to a node of no tree at the
// id that the output will allocate first. The first pass reads a copy of the
// next leaf there and passes. Once the output has written its first node
// over it, the second pass fails the check on that id after it produced
// entries, which halts the engine as a read error there would.
class fx_test_set_fault_halt extends fx_test_set_error_build;
  function new(fx_env env);
    super.new(env);
    min_commands = 1;
  endfunction

  function fx_node_t node_at(bit [31:0] id);
    return env.mem.read_block(env.mem.pool_base + 512 * id, 16);
  endfunction

  function void node_put(bit [31:0] id, fx_node_t n);
    env.mem.write_block(env.mem.pool_base + 512 * id, n, 16);
  endfunction

  task body();
    fx_tree_image img;
    fx_node_t copy, left;
    bit [31:0] spare, status, cause, kept[$], depth;
    int unsigned k = 6;
    fx_cmd c;

    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 8;
    env.builder.root_children_max = 8;
    env.int_enable = 32'h0001_0000;
    env.drv.write(fx_regs::IntEnable, env.int_enable);
    env.build(1, 2);
    env.build(2, 0);
    env.build(3, 0);
    env.hand_in_built();
    img = env.builder.images[1];
    env.read_reg(fx_regs::Bump, spare);
    env.expect_reg(fx_regs::StackDepth, 0, '1, "STACK_DEPTH before the set operation");

    // Leaf k - 1 links to a copy of leaf k at the first id past BUMP
    copy = node_at(img.levels[0][k].id);
    node_put(spare, copy);
    left = node_at(img.levels[0][k - 1].id);
    left.header.right = spare;
    node_put(img.levels[0][k - 1].id, left);
    forget_tree(1);
    $display("leaf %0d (node %0d) links to node %0d, a copy of leaf %0d (node %0d)", k - 1,
             img.levels[0][k - 1].id, spare, k, img.levels[0][k].id);

    // UNION with an empty tree, so every input entry goes to the output
    env.enable_rings();
    watch_irq();
    c = set_cmd(OpUnion, 1, 2, 3);
    c.may_give_up = 1;
    env.agents[0].push(c);
    env.wait_agents(400000);
    env.cycles(200);
    $display("UNION completed with %s, node %0d read %0d times", fx_cmd::cpl_sprint(c.cpl), spare,
             env.mem.reads_of(spare));
    env.sb.replay();
    env.read_reg(fx_regs::Status, status);
    env.read_reg(fx_regs::FatalCause, cause);
    $display("STATUS 0x%02h FATAL_CAUSE 0x%0h", status[4:0], cause);

    if (c.cpl.status == StatusOk) begin
      // The output node on that id was still open when the input read it
      fx_node_t n;
      $display("the input's read of node %0d saw the copy, so no check failed", spare);
      if (status[1] || status[4])
        fx_report::error($sformatf("STATUS 0x%02h after a set operation that completed OK", status[4:0]));

      // The output may hold that id, so lookups of every output key must
      // see the output's node and not the copy the input read
      env.refresh_keys();
      env.check_trees();
      n = node_at(spare);
      $display("node %0d after the flush: tree %0d level %0d fill %0d", spare, n.header.tree, n.header.level,
               n.header.fill);
      foreach (env.key_list[3][i]) env.agents[i % NumRings].push(cmd(OpSearch, 3, env.key_list[3][i]));
      repeat (100) env.agents[$urandom_range(NumRings - 1)].push(env.lookup(3));
      env.drain();
      min_commands = 1 + env.key_list[3].size() + 100;
    end else begin
      longint unsigned bound = fx_ref_model::max_nodes(env.model.trees[1].size());
      int unsigned headless = 0;
      if (!status[1] || cause != 32'h4 || !fatal_seen)
        fx_report::error($sformatf("no fatal halt after a failed check in the second pass (STATUS 0x%0h FATAL_CAUSE 0x%0h)",
                                   status, cause));
      if (!status[4]) fx_report::error("STATUS.TREE_FAULT not set after a failed check in the second pass");
      env.drv.write(fx_regs::TreeSel, 3);
      env.expect_reg(fx_regs::TreeRoot, NodeNone, '1, "root of the output after the halt");
      env.expect_reg(fx_regs::TreeInfo, 0, 32'hf, "height of the output after the halt");
      flush();
      kept_nodes(kept, depth);
      foreach (kept[i]) begin
        fx_node_t n = node_at(kept[i]);
        if (n.header.tree != 3) headless++;
      end
      $display("halt: %0d nodes kept, %0d without the output's tree id, STACK_DEPTH %0d", kept.size(), headless, depth);
      if (kept.size() == 0 || kept.size() > bound)
        fx_report::error($sformatf("%0d nodes kept after the halt, expected 1 to %0d", kept.size(), bound));
      if (headless > MaxHeight) fx_report::error($sformatf("%0d kept nodes lack the output's tree id", headless));
      if (!(spare inside {kept})) fx_report::error($sformatf("node %0d is not among the kept nodes", spare));
    end
  endtask
endclass

// A DELETE whose leaf merges and whose level-1 node must then borrow or
// merge, where both level-1 neighbours carry a wrong tree id. The sibling
// check fails above the leaf level, so the DELETE must give up with
// MEM_ERROR and a tree fault, leave the tree as it was but for the counts on
// its path, and let the engine go on.
class fx_test_update_fault_sibling_upper extends fx_test_update_fault;
  localparam int unsigned Faulty = 1;
  localparam int unsigned Healthy = 2;

  function new(fx_env env);
    super.new(env, 1, 0);
    min_commands = 200;
  endfunction

  // Polls STATUS until the command completes, and stops at a fatal halt
  task wait_or_halt(fx_cmd c, int unsigned limit, output bit halted);
    bit [31:0] status, cause;
    longint unsigned start = env.axi.cycle;
    halted = 0;
    while (!c.done && env.axi.cycle - start < limit) begin
      env.cycles(100);
      env.read_reg(fx_regs::Status, status);
      if (status[1]) begin
        env.read_reg(fx_regs::FatalCause, cause);
        fx_report::error($sformatf("STATUS.FATAL set with FATAL_CAUSE 0x%0h and TREE_FAULT %0b, DELETE %s",
                                   cause, status[4], c.done ? "completed" : "not completed"));
        halted = 1;
        return;
      end
    end
    if (!c.done) fx_report::error($sformatf("DELETE not completed after %0d cycles", limit));
  endtask

  task body();
    fx_tree_image img;
    fx_node root, upper, parent, leaf, left, right;
    int unsigned upper_entry, parent_entry, leaf_entry, parent_index;
    fx_node_t saved[bit [31:0]];
    table_entry_t entry_before;
    bit [31:0] bump_before, depth_before, available_before, limbo_before;
    key_t key;
    fx_cmd del;
    bit halted;
    int unsigned trees[$] = '{Healthy};

    // Height 4 at minimum fill: 2 x 15 x 15 x 15 leaves of 15 keys
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.build(Faulty, 4);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_max = 4;
    env.build(Healthy, 3);
    env.hand_in_built();
    img = env.builder.images[Faulty];
    root = img.levels[3][0];

    // A level-1 node inside its parent, so both neighbours are its siblings
    upper_entry = $urandom_range(root.children.size() - 1);
    upper = root.children[upper_entry];
    parent_entry = $urandom_range(upper.children.size() - 2, 1);
    parent = upper.children[parent_entry];
    foreach (img.levels[1][i]) if (img.levels[1][i] == parent) parent_index = i;
    left = img.levels[1][parent_index - 1];
    right = img.levels[1][parent_index + 1];
    leaf_entry = $urandom_range(parent.children.size() - 2, 1);
    leaf = parent.children[leaf_entry];
    key = leaf.keys[$urandom_range(leaf.keys.size() - 1)];
    begin
      fx_node_t raw = node_at(left.id);
      raw.header.tree = Healthy;
      node_put(left.id, raw);
      raw = node_at(right.id);
      raw.header.tree = Healthy;
      node_put(right.id, raw);
    end
    $display("tree %0d: %0d keys, height %0d. DELETE of key 0x%016h in leaf %0d (%0d keys, entry %0d of node %0d with %0d entries, entry %0d of node %0d, entry %0d of the root); level-1 neighbours %0d and %0d carry tree id %0d",
             Faulty, env.key_list[Faulty].size(), img.height, key, leaf.id, leaf.keys.size(), leaf_entry, parent.id,
             parent.children.size(), parent_entry, upper.id, upper_entry, left.id, right.id, Healthy);

    // Saved state. The faulty tree is left out of the tree checks.
    foreach (img.levels[l, i]) saved[img.levels[l][i].id] = node_at(img.levels[l][i].id);
    forget_tree(Faulty);
    tree_entry(Faulty, entry_before.root, entry_before.info, entry_before.csn);
    env.read_reg(fx_regs::Bump, bump_before);
    env.read_reg(fx_regs::StackDepth, depth_before);
    env.read_reg(fx_regs::Available, available_before);
    env.read_reg(fx_regs::LimboCount, limbo_before);
    env.enable_rings();

    // The DELETE among traffic on the healthy tree
    del = cmd(OpDelete, Faulty, key);
    del.expect_error = 1;
    env.agents[0].push(del);
    traffic(150, 8'hfe, trees);
    wait_or_halt(del, 200000, halted);
    if (halted) begin
      min_commands = 0;
      return;
    end
    drain_within(400000);
    $display("DELETE completed with %s", fx_cmd::cpl_sprint(del.cpl));
    $display("reads: leaf %0d %0d times, node %0d %0d times, neighbours %0d and %0d %0d and %0d times", leaf.id,
             env.mem.reads_of(leaf.id), parent.id, env.mem.reads_of(parent.id), left.id, right.id,
             env.mem.reads_of(left.id), env.mem.reads_of(right.id));
    expect_tree_fault(1, "after the DELETE");
    env.expect_reg(fx_regs::FatalCause, 0, '1, "FATAL_CAUSE after the DELETE");

    // Table, allocator and every node after a flush
    env.check_trees();
    env.expect_reg(fx_regs::Bump, bump_before, '1, "BUMP after the give-up");
    env.expect_reg(fx_regs::StackDepth, depth_before, '1, "STACK_DEPTH after the give-up");
    env.expect_reg(fx_regs::Available, available_before, '1, "AVAILABLE after the give-up");
    env.expect_reg(fx_regs::LimboCount, limbo_before, '1, "LIMBO_COUNT after the give-up");
    check_given_up(Faulty, entry_before, saved, '{root.id, upper.id, parent.id}, '{upper_entry, parent_entry, leaf_entry},
                   -1, "DELETE");

    // The key and its leaf are still there, and the engine goes on
    clear_tree_fault();
    env.agents[1].push(cmd(OpSearch, Faulty, key));
    foreach (leaf.keys[i]) env.agents[2 + i % 6].push(cmd(OpSearch, Faulty, leaf.keys[i]));
    traffic(50, 8'hfe, trees);
    drain_within(400000);
    expect_tree_fault(0, "after lookups of the DELETE's leaf");
  endtask
endclass
