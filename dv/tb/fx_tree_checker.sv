// Structural check of a tree's memory image against the rules and the model

class fx_tree_checker;
  fx_axi_mem mem;
  fx_ref_model model;
  bit [47:0] pool_base;
  longint unsigned pool_nodes;
  bit [31:0] bump;
  string problems[$];

  local bit visited[bit [31:0]];
  local bit [31:0] level_ids[][$];
  local key_t found[key_t];
  local int unsigned tree;

  function new(fx_axi_mem mem, fx_ref_model model);
    this.mem = mem;
    this.model = model;
  endfunction

  local function void problem(string msg);
    if (problems.size() < 20) problems.push_back($sformatf("tree %0d: %s", tree, msg));
    else if (problems.size() == 20) problems.push_back("more problems not listed");
  endfunction

  static function bit below(key_t key, key_t bound, bit inf);
    return inf || key < bound;
  endfunction

  static function bit at_or_above(key_t key, key_t bound, bit inf);
    return inf || key >= bound;
  endfunction

  // Returns the subtree count the walk found
  local function longint unsigned walk(bit [31:0] id, int level, bit is_root, key_t low, bit low_inf,
                                       key_t high, bit high_inf);
    fx_node_t n;
    longint unsigned total = 0;
    string at = $sformatf("node %0d", id);

    if (id == NodeNone || id >= pool_nodes) begin
      problem($sformatf("%s at level %0d is outside the pool", at, level));
      return 0;
    end
    if (id >= bump) problem($sformatf("%s is not below BUMP %0d", at, bump));
    if (visited.exists(id)) begin
      problem($sformatf("%s reached twice", at));
      return 0;
    end
    visited[id] = 1;
    level_ids[level].push_back(id);
    n = mem.read_block(pool_base + 512 * id, 16);

    if (n.header.level != level) problem($sformatf("%s level %0d, expected %0d", at, n.header.level, level));
    if (n.header.level_pad != 0 || n.header.flags_pad != 0 || n.header.tree_pad != 0 ||
        n.header.reserved != 0)
      problem($sformatf("%s has nonzero reserved header bits", at));
    if (n.header.tree != tree) problem($sformatf("%s belongs to tree %0d", at, n.header.tree));
    if (n.header.flags.dead) problem($sformatf("%s is marked dead", at));
    if (n.header.flags.low_inf != low_inf || (!low_inf && n.header.low_fence != low))
      problem($sformatf("%s low fence %0h inf %0b, expected %0h inf %0b", at, n.header.low_fence,
                        n.header.flags.low_inf, low, low_inf));
    if (n.header.flags.high_inf != high_inf || (!high_inf && n.header.high_fence != high))
      problem($sformatf("%s high fence %0h inf %0b, expected %0h inf %0b", at, n.header.high_fence,
                        n.header.flags.high_inf, high, high_inf));
    if (n.header.fill > NodeEntries) begin
      problem($sformatf("%s fill %0d", at, n.header.fill));
      return 0;
    end
    if (!is_root && n.header.fill < MinFill) problem($sformatf("%s fill %0d below half", at, n.header.fill));
    if (is_root && n.header.fill < (level == 0 ? 1 : 2))
      problem($sformatf("root %s fill %0d", at, n.header.fill));

    for (int i = 0; i < n.header.fill; i++) begin
      key_t key = n.entries[i].key;
      if (i > 0 && key <= n.entries[i-1].key)
        problem($sformatf("%s entry %0d key %0h not above %0h", at, i, key, n.entries[i-1].key));
      if (!(at_or_above(key, low, low_inf) && below(key, high, high_inf)))
        problem($sformatf("%s entry %0d key %0h outside its fences", at, i, key));
    end

    if (level == 0) begin
      for (int i = 0; i < n.header.fill; i++) begin
        if (found.exists(n.entries[i].key)) problem($sformatf("%s key %0h twice", at, n.entries[i].key));
        found[n.entries[i].key] = n.entries[i].value;
      end
      total = n.header.fill;
    end else begin
      if (!low_inf && n.entries[0].key != low)
        problem($sformatf("%s entry 0 key %0h is not the low fence %0h", at, n.entries[0].key, low));
      for (int i = 0; i < n.header.fill; i++) begin
        fx_child_t child = n.entries[i].value;
        bit last = (i + 1 == n.header.fill);
        longint unsigned got;
        got = walk(child.id, level - 1, 0, n.entries[i].key, low_inf && i == 0,
                   last ? high : n.entries[i+1].key, last && high_inf);
        if (got != child.count)
          problem($sformatf("%s entry %0d child count %0d, subtree holds %0d", at, i, child.count, got));
        total += got;
      end
    end
    if (n.header.count != total)
      problem($sformatf("%s subtree count %0d, holds %0d", at, n.header.count, total));
    return total;
  endfunction

  // Nodes the last check walked
  function int unsigned nodes_seen();
    return visited.num();
  endfunction

  // Number of problems found in tree t with the given root and height
  function int unsigned check(int unsigned t, bit [31:0] root, int unsigned height);
    tree = t;
    problems.delete();
    visited.delete();
    found.delete();

    if (height == 0) begin
      if (root != NodeNone) problem($sformatf("empty tree has root %0d", root));
    end else if (height > MaxHeight) begin
      problem($sformatf("height %0d", height));
    end else begin
      level_ids = new[height];
      void'(walk(root, height - 1, 1, 0, 1, '1, 1));

      // Right links across each level
      for (int level = 0; level < height; level++)
        for (int i = 0; i < level_ids[level].size(); i++) begin
          fx_node_t n = mem.read_block(pool_base + 512 * level_ids[level][i], 16);
          bit [31:0] expect_right = (i + 1 < level_ids[level].size()) ? level_ids[level][i+1] : NodeNone;
          if (n.header.right != expect_right)
            problem($sformatf("node %0d right link %0d, expected %0d", level_ids[level][i],
                              n.header.right, expect_right));
        end
    end

    // Contents against the model
    if (found.num() != model.trees[t].size())
      problem($sformatf("image holds %0d keys, model %0d", found.num(), model.trees[t].size()));
    foreach (found[key])
      if (!model.trees[t].kv.exists(key))
        problem($sformatf("key %0h in the image, not in the model", key));
      else if (model.trees[t].kv[key] != found[key])
        problem($sformatf("key %0h value %0h, model %0h", key, found[key], model.trees[t].kv[key]));
    return problems.size();
  endfunction
endclass
