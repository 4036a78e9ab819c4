// Transaction-level model of the trees and the command table

typedef class fx_node;
typedef class fx_tree_image;

typedef struct {
  fx_status_e status;
  bit replaced;
  bit changed;
  bit out_changed;
  bit either;
  key_t key;
  key_t value;
} fx_result_s;

// One ordered map of 64-bit keys to 64-bit values
class fx_tree_map;
  key_t kv[key_t];
  local key_t sorted[$];
  local bit sorted_valid;

  function void clear();
    kv.delete();
    sorted_valid = 0;
  endfunction

  function void put(key_t key, key_t value);
    kv[key] = value;
    sorted_valid = 0;
  endfunction

  function void remove(key_t key);
    kv.delete(key);
    sorted_valid = 0;
  endfunction

  function int unsigned size();
    return kv.num();
  endfunction

  // Largest key below key. The sorted copy is used because one simulator's
  // prev() and next() do not search from an index that is not in the array.
  function bit pred(key_t key, output key_t found);
    longint unsigned at;
    refresh();
    at = lower_bound(key, 0);
    found = key;
    if (at == 0) return 0;
    found = sorted[at - 1];
    return 1;
  endfunction

  // Smallest key above key
  function bit succ(key_t key, output key_t found);
    longint unsigned at;
    refresh();
    at = lower_bound(key, 1);
    found = key;
    if (at >= sorted.size()) return 0;
    found = sorted[at];
    return 1;
  endfunction

  function bit min(output key_t found);
    return kv.first(found);
  endfunction

  function bit max(output key_t found);
    return kv.last(found);
  endfunction

  // Keys in lo..hi inclusive by walking, used as the brute-force reference
  function longint unsigned count_walk(key_t lo, key_t hi);
    key_t k;
    longint unsigned n = 0;
    if (lo > hi || !kv.first(k)) return 0;
    do if (k >= lo && k <= hi) n++; while (k < hi && kv.next(k));
    return n;
  endfunction

  // The same by binary search over a sorted copy, which large trees need
  function longint unsigned count(key_t lo, key_t hi);
    if (lo > hi) return 0;
    refresh();
    return lower_bound(hi, 1) - lower_bound(lo, 0);
  endfunction

  // Up to max keys of lo..hi in increasing order
  function void range(key_t lo, key_t hi, longint unsigned max, ref key_t found[$]);
    longint unsigned at;
    found.delete();
    if (lo > hi) return;
    refresh();
    at = lower_bound(lo, 0);
    while (at < sorted.size() && sorted[at] <= hi && found.size() < max) begin
      found.push_back(sorted[at]);
      at++;
    end
  endfunction

  local function void refresh();
    if (sorted_valid) return;
    sorted.delete();
    foreach (kv[k]) sorted.push_back(k);
    sorted_valid = 1;
  endfunction

  // Index of the first key >= key, or > key with after set
  local function longint unsigned lower_bound(key_t key, bit after);
    longint unsigned lo = 0, hi = sorted.size();
    while (lo < hi) begin
      longint unsigned mid = (lo + hi) / 2;
      if (sorted[mid] < key || (after && sorted[mid] == key)) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction
endclass

class fx_ref_model;
  fx_tree_map trees[NumTrees];
  bit [31:0] csn[NumTrees];

  // Pool knowledge for NO_SPACE. A negative free_nodes means the pool holds
  // anything the tests ask for. With tight set, an INSERT of a new key and a
  // set operation may complete either way, and the completion decides.
  longint free_nodes = -1;
  bit tight;
  fx_tree_image shapes[NumTrees];
  longint unsigned either_seen;

  // With exact_pool set, a split on a known shape is applied to it instead
  // of forgetting the shape, and a set operation whose output can only be a
  // root leaf takes exactly one node. The scoreboard then replays in an
  // order retirement could have had, so free_nodes follows the serial order.
  bit exact_pool;

  // Nodes of a set operation's output by its result count, for counts whose
  // shape the fill rules leave open, as a test measured them on an earlier
  // output of the same count
  int set_nodes[longint unsigned];

  function new();
    foreach (trees[i]) trees[i] = new();
    reset();
  endfunction

  function void reset();
    foreach (trees[i]) begin
      trees[i].clear();
      csn[i] = 0;
      shapes[i] = null;
    end
    free_nodes = -1;
    tight = 0;
    exact_pool = 0;
    set_nodes.delete();
  endfunction

  // A copy of a tree's shape that the model may change
  function void follow_shape(int unsigned tree, fx_tree_image img);
    shapes[tree] = img.copy();
  endfunction

  // Commands whose engines are in the build. The others complete INVALID.
  static function bit engine_present(bit [7:0] opcode);
    case (opcode)
      OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount: return 1;
      OpInsert, OpDelete, OpScan, OpUnion, OpIntersect, OpDifference: return 1;
      default: return 0;
    endcase
  endfunction

  // Commands whose results execute() can predict; tests generate no others
  static function bit modelled(bit [7:0] opcode);
    return opcode inside {OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount, OpInsert, OpDelete,
                          OpScan, OpUnion, OpIntersect, OpDifference};
  endfunction

  static function bit is_writer(bit [7:0] opcode);
    return opcode == OpInsert || opcode == OpDelete;
  endfunction

  // Decode: INVALID cases and the composed key
  static function bit decode(fx_desc_t desc, bit [127:0] regs[4], output key_t key);
    bit bad = 0;
    key = desc.key;
    if (!engine_present(desc.opcode)) bad = 1;
    if (desc.tree_a >= NumTrees) bad = 1;
    if (fx_is_set_op(desc.opcode) && (desc.tree_b >= NumTrees || desc.tree_out >= NumTrees ||
                                      desc.tree_out == desc.tree_a || desc.tree_out == desc.tree_b))
      bad = 1;
    for (int i = 0; i < 4; i++) begin
      fx_compose_t f = desc.compose[i];
      if (f.enable) begin
        int unsigned w = f.width, s = f.src_offset, d = f.dst_offset;
        if (w == 0 || w > 64 || s + w > 64 || d + w > 64) begin
          bad = 1;
        end else begin
          key_t half = f.value_half ? regs[f.src_index][127:64] : regs[f.src_index][63:0];
          key_t mask = (w == 64) ? '1 : ((key_t'(1) << w) - 1);
          key_t bits = (half >> s) & mask;
          key = (key & ~(mask << d)) | (bits << d);
        end
      end
    end
    return bad;
  endfunction

  // Fewest nodes a tree of n keys can have
  static function longint unsigned min_nodes(longint unsigned n);
    longint unsigned level_nodes = (n + NodeEntries - 1) / NodeEntries;
    longint unsigned total = level_nodes;
    while (level_nodes > 1) begin
      level_nodes = (level_nodes + NodeEntries - 1) / NodeEntries;
      total += level_nodes;
    end
    return total;
  endfunction

  // More nodes than a well-formed tree of n keys can have. Non-root nodes
  // hold at least MinFill entries, and each level may round up once.
  static function longint unsigned max_nodes(longint unsigned n);
    longint unsigned level_nodes, total;
    if (n == 0) return 0;
    level_nodes = (n / MinFill) ? n / MinFill : 1;
    total = level_nodes;
    while (level_nodes > 1) begin
      level_nodes = (level_nodes + MinFill - 1) / MinFill;
      total += level_nodes + 1;
    end
    return total;
  endfunction

  // Nodes an INSERT of a new key takes when the tree's shape is known, else -1.
  // Full nodes from the leaf up split, and a full root adds a new root.
  function int insert_need(int unsigned tree, key_t key);
    fx_node path[$];
    int need = 0;
    if (shapes[tree] == null) return -1;
    if (shapes[tree].height == 0) return 1;
    shapes[tree].path_nodes(key, path);
    foreach (path[i]) if (path[i].unsure) return -1;
    for (int i = path.size() - 1; i >= 0; i--) begin
      if (path[i].keys.size() < NodeEntries) return need;
      need++;
    end
    return need + 1;
  endfunction

  // Most nodes that INSERTs of the given new keys can take from a built
  // tree, in any order and with any split points. Every node below the root
  // keeps at least MinFill entries, so a node whose range grows past
  // NodeEntries entries ends as at most entries / MinFill nodes, and a root
  // that splits gets a new root above it.
  static function longint unsigned most_nodes_taken(fx_tree_image img, key_t keys[$]);
    longint unsigned total = 0, grown;
    if (img.height == 0) return keys.size() ? max_nodes(keys.size()) : 0;
    grown = range_growth(img.levels[img.height - 1][0], keys, total);
    while (grown != 0) begin
      longint unsigned entries = grown + 1;
      total++;
      grown = (entries > NodeEntries) ? entries / MinFill - 1 : 0;
      total += grown;
    end
    return total;
  endfunction

  // New nodes beside n from the keys in its range, with those below it added to total
  local static function longint unsigned range_growth(fx_node n, key_t keys[$], ref longint unsigned total);
    longint unsigned entries = n.keys.size();
    longint unsigned grown;
    if (n.level == 0) begin
      entries += keys.size();
    end else begin
      foreach (n.children[i]) begin
        fx_node child = n.children[i];
        key_t below[$] = keys.find(k) with ((child.low_inf || k >= child.low) && (child.high_inf || k < child.high));
        entries += range_growth(child, below, total);
      end
    end
    grown = (entries > NodeEntries) ? entries / MinFill - 1 : 0;
    total += grown;
    return grown;
  endfunction

  // A new key that splits every full node from its leaf up, applied to the
  // shape. The model keeps 16 of the 31 entries on the left. The engine may
  // split one entry apart, so both halves are marked unsure. A full root
  // gets a new root above it.
  local function void split_path(int unsigned tree, key_t key);
    fx_tree_image img = shapes[tree];
    fx_node path[$];
    key_t entry = key;
    img.path_nodes(key, path);
    for (int i = path.size() - 1; i >= 0; i--) begin
      fx_node n = path[i];
      fx_node right;
      n.keys.push_back(entry);
      if (n.keys.size() <= NodeEntries) return;
      n.keys.sort();
      right = new(n.level);
      right.id = NodeNone;
      while (n.keys.size() > (NodeEntries + 2) / 2) right.keys.push_front(n.keys.pop_back());
      right.low = right.keys[0];
      right.high = n.high;
      right.high_inf = n.high_inf;
      n.high = right.low;
      n.high_inf = 0;
      n.unsure = 1;
      right.unsure = 1;
      img.levels[n.level].push_back(right);
      img.node_count++;
      entry = right.low;
      if (i == 0) begin
        fx_node root = new(n.level + 1);
        root.id = NodeNone;
        root.keys.push_back(n.keys[0]);
        root.keys.push_back(entry);
        root.low = n.low;
        root.low_inf = n.low_inf;
        root.high = right.high;
        root.high_inf = right.high_inf;
        img.levels = new[img.height + 1](img.levels);
        img.levels[img.height].push_back(root);
        img.height++;
        img.node_count++;
      end
    end
  endfunction

  // Nodes of a set operation's output where the fill rules leave one shape.
  // Fewer than 2 * MinFill keys fit only a root leaf, and 31 to 44 keys
  // only two leaves under a root. Else the count a test measured, or -1.
  function int set_need(longint unsigned keys);
    if (keys == 0) return 0;
    if (keys < 2 * MinFill) return 1;
    if (keys > NodeEntries && keys < 3 * MinFill) return 3;
    if (set_nodes.exists(keys)) return set_nodes[keys];
    return -1;
  endfunction

  // The pool can no longer be told exactly, so either outcome is accepted
  local function void forget_pool(int unsigned tree);
    shapes[tree] = null;
    if (free_nodes >= 0) begin
      free_nodes = -1;
      tight = 1;
    end
  endfunction

  static function bit parent_of(fx_node parent, fx_node n);
    if (n.low_inf) return parent.low_inf;
    return (parent.low_inf || n.low >= parent.low) && (parent.high_inf || n.low < parent.high);
  endfunction

  // A DELETE applied to the shape. A leaf left with MinFill - 1 keys can
  // only merge when every leaf beside it under its parent holds exactly
  // MinFill, and the merge frees one node. Where the engine may borrow
  // instead, the parent would underflow, or a node is unsure, the shape and
  // the exact free count are dropped.
  local function void delete_from_shape(int unsigned tree, key_t key);
    fx_tree_image img = shapes[tree];
    fx_node path[$];
    fx_node leaf, parent, left, right;
    fx_node beside[$];
    int at[$];
    img.path_nodes(key, path);
    foreach (path[i]) if (path[i].unsure) begin
      forget_pool(tree);
      return;
    end
    leaf = path[path.size() - 1];
    at = leaf.keys.find_first_index(k) with (k == key);
    if (at.size() == 0) begin
      forget_pool(tree);
      return;
    end
    leaf.keys.delete(at[0]);
    if (path.size() == 1) begin
      if (leaf.keys.size() == 0) forget_pool(tree);
      return;
    end
    if (leaf.keys.size() >= MinFill) return;

    // Leaves beside it under the same parent
    parent = path[path.size() - 2];
    foreach (img.levels[0][i]) begin
      fx_node n = img.levels[0][i];
      if (!parent_of(parent, n)) continue;
      if (!leaf.high_inf && !n.low_inf && n.low == leaf.high) beside.push_back(n);
      if (!leaf.low_inf && !n.high_inf && n.high == leaf.low) beside.push_back(n);
    end
    if (beside.size() == 0 || parent.keys.size() - 1 < ((path.size() == 2) ? 2 : MinFill)) begin
      forget_pool(tree);
      return;
    end
    foreach (beside[i]) if (beside[i].unsure || beside[i].keys.size() != MinFill) begin
      forget_pool(tree);
      return;
    end

    // Merge into the left node of the pair and drop the separator
    if (!leaf.low_inf && !beside[0].high_inf && beside[0].high == leaf.low) begin
      left = beside[0];
      right = leaf;
    end else begin
      left = leaf;
      right = beside[0];
    end
    at = parent.keys.find_first_index(k) with (k == right.low);
    if (at.size() == 0) begin
      forget_pool(tree);
      return;
    end
    parent.keys.delete(at[0]);
    foreach (right.keys[i]) left.keys.push_back(right.keys[i]);
    left.keys.sort();
    left.high = right.high;
    left.high_inf = right.high_inf;
    at = img.levels[0].find_first_index(n) with (n == right);
    img.levels[0].delete(at[0]);
    img.node_count--;
    if (free_nodes >= 0) free_nodes++;
  endfunction

  // The output of a set operation from its inputs
  function void set_result(fx_desc_t desc, ref key_t result[key_t]);
    fx_tree_map a = trees[desc.tree_a];
    fx_tree_map b = trees[desc.tree_b];
    result.delete();
    if (desc.opcode == OpUnion) foreach (b.kv[k]) result[k] = b.kv[k];
    foreach (a.kv[k])
      if (desc.opcode == OpUnion || (desc.opcode == OpIntersect) == b.kv.exists(k)) result[k] = a.kv[k];
  endfunction

  // How a completed status sits with the pool as it stands: 2 when the
  // command takes no node, or fails and the pool is short, or the pool
  // cannot tell, 1 when it takes nodes the pool holds, 0 when the pool
  // says otherwise. Changes nothing.
  function int pool_fit(fx_desc_t desc, key_t key, fx_status_e seen);
    int need = -1;
    if (free_nodes < 0) return 2;
    if (desc.opcode == OpInsert && !trees[desc.tree_a].kv.exists(key)) begin
      need = insert_need(desc.tree_a, key);
    end else if (exact_pool && fx_is_set_op(desc.opcode) && trees[desc.tree_out].size() == 0) begin
      key_t result[key_t];
      set_result(desc, result);
      need = set_need(result.num());
    end
    if (need <= 0) return 2;
    if (seen == StatusNoSpace) return (need > free_nodes) ? 2 : 0;
    if (seen == StatusOk) return (need <= free_nodes) ? 1 : 0;
    return 2;
  endfunction

  // Point commands, with the pool ample
  function fx_result_s execute(bit [7:0] opcode, int unsigned tree, key_t key, key_t upper,
                               key_t value);
    fx_desc_t desc = '0;
    key_t pairs[$];
    desc.opcode = opcode;
    desc.tree_a = tree;
    desc.upper_key = upper;
    desc.value = value;
    return execute_cmd(desc, key, 0, pairs);
  endfunction

  // Result of a valid command against the current state, applying writes.
  // SCAN returns its pairs as key, value, key, value. saw_no_space settles a
  // case the pool knowledge leaves open.
  function fx_result_s execute_cmd(fx_desc_t desc, key_t key, bit saw_no_space, ref key_t pairs[$]);
    fx_result_s r;
    bit [7:0] opcode = desc.opcode;
    int unsigned tree = desc.tree_a;
    key_t upper = desc.upper_key;
    key_t value = desc.value;
    fx_tree_map t = trees[tree];
    key_t found;
    r.status = StatusOk;
    r.replaced = 0;
    r.changed = 0;
    r.out_changed = 0;
    r.either = 0;
    r.key = 0;
    r.value = 0;
    pairs.delete();
    case (opcode)
      OpSearch: begin
        if (t.kv.exists(key)) begin
          r.key = key;
          r.value = t.kv[key];
        end else begin
          r.status = StatusNotFound;
          r.key = key;
        end
      end
      OpPred, OpSucc: begin
        bit hit = (opcode == OpPred) ? t.pred(key, found) : t.succ(key, found);
        if (hit) begin
          r.key = found;
          r.value = t.kv[found];
        end else begin
          r.status = StatusNotFound;
          r.key = key;
        end
      end
      OpMin, OpMax: begin
        bit hit = (opcode == OpMin) ? t.min(found) : t.max(found);
        if (hit) begin
          r.key = found;
          r.value = t.kv[found];
        end else begin
          r.status = StatusNotFound;
        end
      end
      OpCount: r.value = t.count(key, upper);
      OpScan: begin
        key_t keys[$];
        t.range(key, upper, desc.max_count, keys);
        foreach (keys[i]) begin
          pairs.push_back(keys[i]);
          pairs.push_back(t.kv[keys[i]]);
        end
        r.value = keys.size();
        if (keys.size() != 0) r.key = keys[keys.size() - 1];
      end
      OpInsert: begin
        r.key = key;
        if (t.kv.exists(key)) begin
          r.value = t.kv[key];
          r.replaced = 1;
        end else begin
          int need = insert_need(tree, key);
          bit fail = 0;
          if (free_nodes >= 0 && need >= 0) fail = need > free_nodes;
          else if (tight || free_nodes >= 0) begin
            r.either = 1;
            fail = saw_no_space;
          end
          if (fail) begin
            r.status = StatusNoSpace;
            r.key = 0;
            return r;
          end
          if (need > 0 && exact_pool) split_path(tree, key);
          else if (need > 0 || need < 0) shapes[tree] = null;
          else if (shapes[tree] != null) begin
            fx_node path[$];
            shapes[tree].path_nodes(key, path);
            path[path.size() - 1].keys.push_back(key);
          end
          if (free_nodes >= 0 && need >= 0) free_nodes -= need;
          else if (free_nodes >= 0) free_nodes = -1;
        end
        t.put(key, value);
        r.changed = 1;
      end
      OpDelete: begin
        r.key = key;
        if (t.kv.exists(key)) begin
          r.value = t.kv[key];
          t.remove(key);
          r.changed = 1;
          if (exact_pool && shapes[tree] != null) delete_from_shape(tree, key);
          else shapes[tree] = null;
        end else begin
          r.status = StatusNotFound;
        end
      end
      OpUnion, OpIntersect, OpDifference: begin
        fx_tree_map b = trees[desc.tree_b];
        fx_tree_map out = trees[desc.tree_out];
        key_t result[key_t];
        longint unsigned bound;
        set_result(desc, result);
        case (opcode)
          OpUnion: bound = t.size() + b.size();
          OpIntersect: bound = (t.size() < b.size()) ? t.size() : b.size();
          default: bound = t.size();
        endcase
        if (out.size() != 0) begin
          r.status = StatusOutputNotEmpty;
          return r;
        end
        if (exact_pool && free_nodes >= 0 && set_need(result.num()) > 0) begin
          if (free_nodes < set_need(result.num())) begin
            r.status = StatusNoSpace;
            return r;
          end
          free_nodes -= set_need(result.num());
        end else if (result.num() != 0 && (free_nodes >= 0 || tight)) begin
          bit fail;
          if (free_nodes >= 0 && free_nodes < min_nodes(result.num())) fail = 1;
          else if (free_nodes >= 0 && !tight && free_nodes >= max_nodes(bound)) fail = 0;
          else begin
            r.either = 1;
            fail = saw_no_space;
          end
          if (fail) begin
            r.status = StatusNoSpace;
            return r;
          end
          free_nodes = -1;
          tight = 1;
        end
        r.value = result.num();
        if (result.num() != 0) begin
          foreach (result[k]) out.put(k, result[k]);
          shapes[desc.tree_out] = null;
          r.out_changed = 1;
        end
      end
      default: $fatal(1, "reference model has no command 0x%02h", opcode);
    endcase
    if (r.changed) csn[tree]++;
    if (r.out_changed) csn[desc.tree_out]++;
    if (r.either) either_seen++;
    return r;
  endfunction
endclass

// One input of a SCAN or set operation as the engine reads it, with the
// entries before the first failed check
class fx_input;
  key_t keys[$];
  key_t vals[$];

  // Leaf of each entry, counted from the first leaf of the input
  int unsigned leaf_of[$];

  // First unavailable position, or keys.size() + 1 when the input ended
  longint unsigned gone;

  // Leaf count at which the first failed check or failed read happened,
  // and whether a check rather than an error response made it unavailable
  int unsigned bad_leaf = 32'hffff_ffff;
  bit by_check;

  function bit ended_clean();
    return gone > keys.size();
  endfunction

  // Leaves up to the one holding position at, where the input is known there
  function int unsigned leaf_at(longint unsigned at);
    if (at < keys.size()) return leaf_of[at];
    return keys.size() ? leaf_of[keys.size() - 1] + 1 : 1;
  endfunction

  // Whether the reads that looking at positions up to at needs, with one leaf
  // read ahead, reach a node that fails its checks
  function bit near_fault(longint unsigned at);
    return bad_leaf != 32'hffff_ffff && bad_leaf <= leaf_at(at) + 1;
  endfunction

  // The input of a well-formed tree from the model
  static function fx_input of_map(fx_tree_map t, key_t from);
    fx_input in = new();
    t.range(from, '1, 64'hffff_ffff_ffff_ffff, in.keys);
    foreach (in.keys[i]) begin
      in.vals.push_back(t.kv[in.keys[i]]);
      in.leaf_of.push_back(0);
    end
    in.gone = in.keys.size() + 1;
    return in;
  endfunction
endclass

// Node checks of scans and set operations, applied to a saved image of the
// trees that break the hand-in rules. Every node a SCAN or set operation
// reads must carry the input's tree id and the expected level, no dead flag,
// a fill of 1 to 30 and a low fence below the high fence unless that is plus
// infinity. The descent needs the start key within the fences, a right link
// needs the next leaf's low fence equal to the high fence before it, and the
// entries must increase within the fences.
class fx_image_walker;
  bit [4095:0] nodes[bit [31:0]];
  bit [31:0] roots[int unsigned];
  int unsigned heights[int unsigned];

  // Nodes whose reads answer with an error response
  bit bad_reads[bit [31:0]];

  function void save(fx_axi_mem mem, bit [47:0] pool_base, bit [31:0] id);
    nodes[id] = mem.read_block(pool_base + 512 * id, 16);
  endfunction

  function bit walked(int unsigned tree);
    return roots.exists(tree);
  endfunction

  local function bit node_ok(bit [31:0] id, int unsigned tree, int unsigned level, output fx_node_t n);
    n = '0;
    if (!nodes.exists(id)) return 0;
    n = nodes[id];
    if (n.header.tree != tree || n.header.level != level || n.header.flags.dead) return 0;
    if (n.header.fill < 1 || n.header.fill > NodeEntries) return 0;
    if (!n.header.flags.high_inf && !n.header.flags.low_inf && n.header.low_fence >= n.header.high_fence)
      return 0;
    return 1;
  endfunction

  static function bit in_fences(fx_node_t n, key_t key);
    return (n.header.flags.low_inf || key >= n.header.low_fence) &&
           (n.header.flags.high_inf || key < n.header.high_fence);
  endfunction

  // The input of tree from key from: the descent to the leaf of from, then
  // the right links. A set operation input starts from minus infinity, which
  // only a low fence of minus infinity holds.
  function fx_input read(int unsigned tree, key_t from, bit leftmost = 0);
    fx_input in = new();
    fx_node_t n, prev;
    bit [31:0] id = roots[tree];
    int unsigned leaf = 0;
    if (heights[tree] == 0) begin
      in.gone = 1;
      return in;
    end
    if (leftmost) from = 0;

    // Descent
    for (int level = heights[tree] - 1; level >= 0; level--) begin
      int unsigned child = 0;
      if (bad_reads.exists(id) || !node_ok(id, tree, level, n) || !in_fences(n, from) ||
          (leftmost && !n.header.flags.low_inf)) begin
        in.bad_leaf = 0;
        in.gone = 0;
        in.by_check = !bad_reads.exists(id);
        return in;
      end
      if (level == 0) break;
      for (int i = 1; i < n.header.fill; i++) if (n.entries[i].key <= from) child = i;
      id = n.entries[child].value[31:0];
    end

    // Leaves along the right links. The entries of a leaf are checked from
    // entry 0, and the input stops at the first that fails, even where
    // entries before it lie below the start key.
    forever begin
      int unsigned first_bad = n.header.fill;
      for (int i = 0; i < n.header.fill; i++) begin
        key_t key = n.entries[i].key;
        if ((i == 0 && !n.header.flags.low_inf && key < n.header.low_fence) ||
            (i > 0 && key <= n.entries[i - 1].key) || (!n.header.flags.high_inf && key >= n.header.high_fence)) begin
          first_bad = i;
          break;
        end
      end
      for (int i = 0; i < first_bad; i++)
        if (leaf != 0 || n.entries[i].key >= from) begin
          in.keys.push_back(n.entries[i].key);
          in.vals.push_back(n.entries[i].value);
          in.leaf_of.push_back(leaf);
        end
      in.gone = in.keys.size();
      if (first_bad != n.header.fill) begin
        in.bad_leaf = leaf;
        in.by_check = 1;
        return in;
      end
      if (n.header.flags.high_inf) begin
        in.gone = in.keys.size() + 1;
        return in;
      end
      leaf++;
      if (n.header.right == NodeNone) begin
        in.bad_leaf = leaf;
        return in;
      end
      prev = n;
      if (bad_reads.exists(n.header.right)) begin
        in.bad_leaf = leaf;
        return in;
      end
      if (!node_ok(n.header.right, tree, 0, n) || n.header.flags.low_inf ||
          n.header.low_fence != prev.header.high_fence) begin
        in.bad_leaf = leaf;
        in.by_check = 1;
        return in;
      end
      if (leaf > 1_000_000) $fatal(1, "image walk of tree %0d does not end", tree);
    end
  endfunction
endclass

// The serial steps of a SCAN and of a set operation over inputs read with
// their node checks
class fx_merge;
  // SCAN: 1 when a step looks where the input is unavailable. pairs gets the
  // pairs written before the stop, looked the last position looked at.
  static function bit scan(key_t from, key_t upper, bit [31:0] max_count, fx_input in,
                           ref key_t pairs[$], output longint unsigned looked);
    longint unsigned at = 0;
    pairs.delete();
    looked = 0;
    if (from > upper) return 0;
    forever begin
      if (pairs.size() / 2 == max_count) return 0;
      looked = at;
      if (at >= in.gone) return 1;
      if (at == in.keys.size() || in.keys[at] > upper) return 0;
      pairs.push_back(in.keys[at]);
      pairs.push_back(in.vals[at]);
      at++;
    end
  endfunction

  // UNION, INTERSECT and DIFFERENCE: 1 when a step looks where an input is
  // unavailable, else the result in out_keys and out_vals
  static function bit set_op(bit [7:0] opcode, fx_input a, fx_input b, ref key_t out_keys[$],
                             ref key_t out_vals[$], output longint unsigned looked_a,
                             output longint unsigned looked_b);
    longint unsigned i = 0, j = 0;
    out_keys.delete();
    out_vals.delete();
    forever begin
      bit end_a = i == a.keys.size() && i < a.gone;
      bit end_b = j == b.keys.size() && j < b.gone;
      looked_a = i;
      looked_b = j;
      case (opcode)
        OpUnion: if (end_a && end_b) return 0;
        OpIntersect: if (end_a || end_b) return 0;
        default: if (end_a) return 0;
      endcase
      if (i >= a.gone || j >= b.gone) return 1;
      if (opcode == OpUnion && end_a) begin
        out_keys.push_back(b.keys[j]);
        out_vals.push_back(b.vals[j]);
        j++;
      end else if (end_b) begin
        out_keys.push_back(a.keys[i]);
        out_vals.push_back(a.vals[i]);
        i++;
      end else if (a.keys[i] == b.keys[j]) begin
        if (opcode != OpDifference) begin
          out_keys.push_back(a.keys[i]);
          out_vals.push_back(a.vals[i]);
        end
        i++;
        j++;
      end else if (a.keys[i] < b.keys[j]) begin
        if (opcode != OpIntersect) begin
          out_keys.push_back(a.keys[i]);
          out_vals.push_back(a.vals[i]);
        end
        i++;
      end else begin
        if (opcode == OpUnion) begin
          out_keys.push_back(b.keys[j]);
          out_vals.push_back(b.vals[j]);
        end
        j++;
      end
    end
  endfunction
endclass
