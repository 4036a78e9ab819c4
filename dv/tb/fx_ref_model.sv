// Transaction-level model of the trees and the command table

typedef struct {
  fx_status_e status;
  bit replaced;
  bit changed;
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

  function new();
    foreach (trees[i]) trees[i] = new();
    reset();
  endfunction

  function void reset();
    foreach (trees[i]) begin
      trees[i].clear();
      csn[i] = 0;
    end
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
    return opcode inside {OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount, OpInsert, OpDelete};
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

  // Result of a valid command against the current state, applying writes
  function fx_result_s execute(bit [7:0] opcode, int unsigned tree, key_t key, key_t upper,
                               key_t value);
    fx_result_s r;
    fx_tree_map t = trees[tree];
    key_t found;
    r.status = StatusOk;
    r.replaced = 0;
    r.changed = 0;
    r.key = 0;
    r.value = 0;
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
      OpInsert: begin
        r.key = key;
        if (t.kv.exists(key)) begin
          r.value = t.kv[key];
          r.replaced = 1;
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
        end else begin
          r.status = StatusNotFound;
        end
      end
      default: $fatal(1, "reference model has no command 0x%02h", opcode);
    endcase
    if (r.changed) csn[tree]++;
    return r;
  endfunction
endclass
