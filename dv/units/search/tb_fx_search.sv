// Unit testbench of the search pipeline
module tb_fx_search;
  import fx_pkg::*;

  localparam int unsigned TestTrees = 9;
  localparam int unsigned EmptyTree = 0;
  localparam int unsigned LeafTree = 1;
  localparam int unsigned DeepTree = 4;
  localparam int unsigned TallTree = 5;
  localparam int unsigned EdgeTree = 6;
  localparam int unsigned PathTree = 8;
  localparam int unsigned MaxFanout = NodeEntries;
  localparam int unsigned WatchdogCycles = 4000000;
  localparam int unsigned LatencyLimitDepthFour = 36;

  logic                             clk;
  logic                             rst_n;

  logic                             disp_search_start_valid;
  fx_start_t                        disp_search_start;
  logic                             search_disp_start_ready;
  logic                             search_disp_result_valid;
  fx_result_t                       search_disp_result;
  logic                             disp_search_result_ready;
  logic                             search_cache_tree_read_valid;
  logic           [TreeIdWidth-1:0] search_cache_tree_read_tree;
  fx_tree_read_t                    cache_search_tree_read;
  logic                             search_cache_path_write_valid;
  fx_path_write_t                   search_cache_path_write;
  logic                             search_cache_req_valid;
  fx_node_req_t                     search_cache_req;
  logic                             cache_search_req_ready;
  logic                             cache_search_rsp_valid;
  fx_node_rsp_t                     cache_search_rsp;
  logic                             cache_wake_valid;
  fx_wake_t                         cache_wake;

  fx_search u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .disp_search_start_valid      (disp_search_start_valid),
      .disp_search_start            (disp_search_start),
      .search_disp_start_ready      (search_disp_start_ready),
      .search_disp_result_valid     (search_disp_result_valid),
      .search_disp_result           (search_disp_result),
      .disp_search_result_ready     (disp_search_result_ready),
      .search_cache_tree_read_valid (search_cache_tree_read_valid),
      .search_cache_tree_read_tree  (search_cache_tree_read_tree),
      .cache_search_tree_read       (cache_search_tree_read),
      .search_cache_path_write_valid(search_cache_path_write_valid),
      .search_cache_path_write      (search_cache_path_write),
      .search_cache_req_valid       (search_cache_req_valid),
      .search_cache_req             (search_cache_req),
      .cache_search_req_ready       (cache_search_req_ready),
      .cache_search_rsp_valid       (cache_search_rsp_valid),
      .cache_search_rsp             (cache_search_rsp),
      .cache_wake_valid             (cache_wake_valid),
      .cache_wake                   (cache_wake),
      .search_mem_pass_active       (),
      .search_mem_pass_tree         (),
      .search_upd_pass_valid        (),
      .upd_search_pass_read_valid   (1'b0),
      .upd_search_pass_read_ctx     ('0),
      .upd_search_pass_read_level   ('0),
      .search_upd_pass_level        ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Tree images and reference maps
  fx_node_t node_mem[int unsigned];
  fx_node_t node_fix[int unsigned];
  fx_tree_entry_t tree_tab[NumTrees];
  fx_path_entry_t path_tab[NumTrees];
  logic [ValueWidth-1:0] ref_map[TestTrees][logic [KeyWidth-1:0]];
  logic [KeyWidth-1:0] ref_keys[TestTrees][$];
  int unsigned next_node_id;
  int unsigned level_nodes[TestTrees][MaxHeight][$];

  // Cache model settings
  int unsigned park_percent;
  int unsigned retry_percent;
  int unsigned stall_percent;
  int unsigned error_percent;
  int unsigned backpressure_percent;
  int unsigned resident_percent;
  bit resident[int unsigned];

  // Scoreboard
  bit outstanding[NumContexts];
  fx_start_t started[NumContexts];
  fx_status_e expect_status[NumContexts];
  logic [63:0] expect_key[NumContexts];
  logic [63:0] expect_value[NumContexts];
  bit expect_error[NumContexts];
  longint unsigned start_cycle[NumContexts];
  longint unsigned last_latency[NumContexts];
  int unsigned tree_reads[NumContexts];
  int unsigned first_req_id[NumContexts];
  bit first_req_seen[NumContexts];
  int unsigned errors;
  int unsigned completed;
  int unsigned op_counts[8'h10];
  int unsigned req_fires;

  // Node-check model, used while a tree breaks the hand-in rules
  bit walk_checks;
  bit expect_fault[NumContexts];
  int unsigned expect_reads[NumContexts];
  int unsigned faults_expected;
  int unsigned fault_pulses;
  int unsigned restarts_most;
  int unsigned failed_checks[NumContexts];

  // B+tree builder
  function automatic int unsigned power(int unsigned base, int unsigned exponent);
    power = 1;
    for (int unsigned i = 0; i < exponent; i++) power = power * base;
  endfunction

  function automatic void split_sizes(int unsigned n, int unsigned groups,
                                      ref int unsigned sizes[$]);
    int unsigned spare;
    sizes.delete();
    if (groups == 1) begin
      sizes.push_back(n);
      return;
    end
    for (int unsigned g = 0; g < groups; g++) sizes.push_back(MinFill);
    spare = n - groups * MinFill;
    while (spare > 0) begin
      int unsigned g;
      g = $urandom_range(groups - 1);
      if (sizes[g] < MaxFanout) begin
        sizes[g]++;
        spare--;
      end
    end
  endfunction

  // Builds tree t of the given height from its reference keys
  function automatic void build_tree(int unsigned t, int unsigned height);
    logic        [KeyWidth-1:0] item_key  [$];
    logic        [        63:0] item_value[$];
    int unsigned                item_count[$];
    int unsigned                n;
    for (int l = 0; l < MaxHeight; l++) level_nodes[t][l].delete();
    tree_tab[t] = '0;
    tree_tab[t].root = NodeNone;
    tree_tab[t].version = 16'(t * 7 + 1);
    tree_tab[t].pin = 1'b1;
    path_tab[t] = '0;
    if (height == 0) return;
    for (int i = 0; i < ref_keys[t].size(); i++) begin
      item_key.push_back(ref_keys[t][i]);
      item_value.push_back(ref_map[t][ref_keys[t][i]]);
      item_count.push_back(1);
    end
    for (int unsigned level = 0; level < height; level++) begin
      int unsigned sizes[$];
      int unsigned groups;
      int unsigned lo;
      int unsigned hi;
      int unsigned base;
      int unsigned ids[$];
      logic [KeyWidth-1:0] fences[$];
      logic [KeyWidth-1:0] next_key[$];
      logic [63:0] next_value[$];
      int unsigned next_count[$];
      n = item_key.size();
      if (level == height - 1) begin
        groups = 1;
        if (n > MaxFanout || (level > 0 && n < 2))
          $fatal(1, "tree %0d cannot be built at height %0d", t, height);
      end else begin
        int unsigned above;
        above = height - 2 - level;
        lo = (n + MaxFanout - 1) / MaxFanout;
        hi = n / MinFill;
        if (above == 0) begin
          if (lo < 2) lo = 2;
          if (hi > MaxFanout) hi = MaxFanout;
        end else begin
          if (lo < 2 * power(MinFill, above)) lo = 2 * power(MinFill, above);
          if (hi > power(MaxFanout, above + 1)) hi = power(MaxFanout, above + 1);
        end
        if (lo > hi) $fatal(1, "tree %0d with %0d items at level %0d has no shape", t, n, level);
        groups = $urandom_range(hi, lo);
      end
      split_sizes(n, groups, sizes);
      for (int unsigned g = 0; g < groups; g++) begin
        ids.push_back(next_node_id);
        next_node_id += 1 + $urandom_range(3);
      end
      // Leaf fences fall anywhere between neighbouring keys, as after deletes
      fences.delete();
      base = 0;
      for (int unsigned g = 0; g < groups; g++) begin
        logic [KeyWidth-1:0] gap;
        fences.push_back(item_key[base]);
        if (level == 0 && g > 0 && $urandom_range(1)) begin
          gap = item_key[base] - item_key[base-1];
          fences[g] = item_key[base] - (random_key() % gap);
        end
        base += sizes[g];
      end
      base = 0;
      for (int unsigned g = 0; g < groups; g++) begin
        fx_node_t node;
        int unsigned total;
        node  = '0;
        total = 0;
        for (int unsigned e = 0; e < sizes[g]; e++) begin
          node.entries[e].key = item_key[base+e];
          if (level == 0) begin
            node.entries[e].value = item_value[base+e];
            total += 1;
          end else begin
            node.entries[e].value = {item_count[base+e][31:0], item_value[base+e][31:0]};
            total += item_count[base+e];
          end
        end
        node.header.low_fence = (g == 0) ? flagged_fence() : fences[g];
        node.header.high_fence = (g + 1 < groups) ? fences[g+1] : flagged_fence();
        node.header.flags.low_inf = g == 0;
        node.header.flags.high_inf = g + 1 == groups;
        node.header.count = total;
        node.header.right = (g + 1 < groups) ? ids[g+1] : NodeNone;
        node.header.level = LevelWidth'(level);
        node.header.fill = FillWidth'(sizes[g]);
        node.header.tree = TreeIdWidth'(t);
        node_mem[ids[g]] = node;
        level_nodes[t][level].push_back(ids[g]);
        next_key.push_back(fences[g]);
        next_value.push_back({32'd0, ids[g]});
        next_count.push_back(total);
        base += sizes[g];
      end
      item_key   = next_key;
      item_value = next_value;
      item_count = next_count;
    end
    tree_tab[t].root   = item_value[0][31:0];
    tree_tab[t].height = HeightWidth'(height);
  endfunction

  function automatic logic [63:0] random_key();
    return {$urandom, $urandom};
  endfunction

  // Bytes of a fence whose infinity flag is set, which no reader may use
  function automatic logic [63:0] flagged_fence();
    case ($urandom_range(4))
      0: return '0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7fff_ffff_ffff_ffff;
      default: return random_key();
    endcase
  endfunction

  // Fills the reference map of tree t with n distinct keys
  function automatic void make_keys(int unsigned t, int unsigned n, int unsigned style);
    logic [KeyWidth-1:0] key;
    ref_map[t].delete();
    ref_keys[t].delete();
    if (style == 1) begin
      ref_map[t][64'd0] = random_key();
      ref_map[t]['1] = random_key();
    end
    while (ref_map[t].num() < n) begin
      if (style == 2) key = 64'($urandom_range(4 * n)) * 3;
      else key = random_key();
      ref_map[t][key] = random_key();
    end
    if (ref_map[t].first(key)) begin
      do ref_keys[t].push_back(key); while (ref_map[t].next(key));
    end
  endfunction

  // Reference results
  function automatic int unsigned rank_le(int unsigned t, logic [63:0] x);
    int unsigned lo;
    int unsigned hi;
    lo = 0;
    hi = ref_keys[t].size();
    while (lo < hi) begin
      int unsigned mid;
      mid = (lo + hi) / 2;
      if (ref_keys[t][mid] <= x) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  task automatic expected(input fx_start_t start, output fx_status_e status,
                          output logic [63:0] key, output logic [63:0] value);
    int unsigned t;
    logic [63:0] k;
    t = start.tree_a;
    k = start.key;
    status = StatusNotFound;
    key = k;
    value = '0;
    unique case (start.opcode)
      OpSearch, OpInsert, OpDelete: begin
        if (ref_map[t].exists(k)) begin
          status = StatusOk;
          value  = ref_map[t][k];
        end
      end
      OpMin: begin
        key = '0;
        if (ref_map[t].first(k)) begin
          status = StatusOk;
          key = k;
          value = ref_map[t][k];
        end
      end
      OpMax: begin
        key = '0;
        if (ref_map[t].last(k)) begin
          status = StatusOk;
          key = k;
          value = ref_map[t][k];
        end
      end
      // Neighbours from the sorted key list, since next and prev of an absent
      // key differ between simulators
      OpSucc: begin
        int unsigned above;
        above = rank_le(t, k);
        if (above < ref_keys[t].size()) begin
          status = StatusOk;
          key = ref_keys[t][above];
          value = ref_map[t][key];
        end
      end
      OpPred: begin
        int unsigned below;
        below = (k == '0) ? 0 : rank_le(t, k - 64'd1);
        if (below > 0) begin
          status = StatusOk;
          key = ref_keys[t][below-1];
          value = ref_map[t][key];
        end
      end
      default: begin
        status = StatusOk;
        key = '0;
        if (start.key <= start.upper_key) begin
          value = rank_le(t, start.upper_key);
          if (start.key != 0) value = value - rank_le(t, start.key - 1);
        end
      end
    endcase
  endtask

  // Descent over the current tree image with the node checks of the
  // specification: tree id, level and dead flag at every node, and the fences
  // for a key-directed step. A key at or above the high fence follows the
  // right link. Returns 1 when a check fails.
  typedef enum {
    WalkKey,
    WalkFirst,
    WalkLast,
    WalkHeader
  } walk_mode_e;

  function automatic bit node_fails(int unsigned t, int unsigned id, int unsigned level);
    fx_node_t n;
    if (!node_mem.exists(id)) return 1'b1;
    n = node_mem[id];
    return n.header.tree != TreeIdWidth'(t) || n.header.level != LevelWidth'(level) ||
        n.header.flags.dead;
  endfunction

  function automatic bit walk(int unsigned t, int unsigned start_id, int unsigned start_level,
                              walk_mode_e mode, logic [63:0] key, output int unsigned leaf,
                              output bit alt_valid, output int unsigned alt_id,
                              output int unsigned alt_level);
    int unsigned id;
    int unsigned level;
    id = start_id;
    level = start_level;
    alt_valid = 1'b0;
    alt_id = 0;
    alt_level = 0;
    leaf = 0;
    for (int step = 0; step < 1000; step++) begin
      fx_node_t n;
      int unsigned pick;
      if (node_fails(t, id, level)) return 1'b1;
      n = node_mem[id];
      if (mode == WalkKey && !(n.header.flags.low_inf || n.header.low_fence <= key)) return 1'b1;
      if (mode == WalkKey && !(n.header.flags.high_inf || key < n.header.high_fence)) begin
        if (n.header.right == NodeNone) return 1'b1;
        alt_valid = 1'b1;
        alt_id = id;
        alt_level = level;
        id = n.header.right;
        continue;
      end
      if (mode == WalkHeader || level == 0) begin
        leaf = id;
        return 1'b0;
      end
      pick = 0;
      if (mode == WalkLast) pick = n.header.fill - 1;
      if (mode == WalkKey) begin
        for (int e = 1; e < n.header.fill; e++) if (n.entries[e].key <= key) pick = e;
        if (pick > 0) begin
          alt_valid = 1'b1;
          alt_id = n.entries[pick-1].value[31:0];
          alt_level = level - 1;
        end
      end
      id = n.entries[pick].value[31:0];
      level--;
    end
    return 1'b1;
  endfunction

  // Whether a command gives up on the current image, and its tree reads per pass
  function automatic bit command_faults(input fx_start_t start, output int unsigned reads);
    int unsigned t;
    int unsigned root;
    int unsigned top;
    int unsigned leaf;
    int unsigned alt_id;
    int unsigned alt_level;
    bit alt_valid;
    logic [63:0] k;
    fx_node_t n;
    t = start.tree_a;
    k = start.key;
    reads = 1;
    if (tree_tab[t].height == 0) return 1'b0;
    root = tree_tab[t].root;
    top  = tree_tab[t].height - 1;
    unique case (start.opcode)
      OpSearch, OpInsert, OpDelete: begin
        return walk(t, root, top, WalkKey, k, leaf, alt_valid, alt_id, alt_level);
      end
      OpMin:   return walk(t, root, top, WalkFirst, k, leaf, alt_valid, alt_id, alt_level);
      OpMax:   return walk(t, root, top, WalkLast, k, leaf, alt_valid, alt_id, alt_level);
      OpSucc: begin
        int unsigned above;
        if (walk(t, root, top, WalkKey, k, leaf, alt_valid, alt_id, alt_level)) return 1'b1;
        n = node_mem[leaf];
        above = 0;
        for (int e = 0; e < n.header.fill; e++) if (n.entries[e].key <= k) above = e + 1;
        if (above < n.header.fill || n.header.right == NodeNone) return 1'b0;
        return node_fails(t, n.header.right, 0);
      end
      OpPred: begin
        if (k == '0) return 1'b0;
        if (walk(t, root, top, WalkKey, k - 1, leaf, alt_valid, alt_id, alt_level)) return 1'b1;
        n = node_mem[leaf];
        if (n.header.fill != 0 && n.entries[0].key <= k - 1) return 1'b0;
        if (!alt_valid) return 1'b0;
        return walk(t, alt_id, alt_level, WalkLast, k, leaf, alt_valid, alt_id, alt_level);
      end
      OpCount: begin
        if (k > start.upper_key) return 1'b0;
        if (k == '0 && start.upper_key == '1) return node_fails(t, root, top);
        if (walk(t, root, top, WalkKey, start.upper_key, leaf, alt_valid, alt_id, alt_level))
          return 1'b1;
        if (k == '0) return 1'b0;
        reads = 2;
        return walk(t, root, top, WalkKey, k - 1, leaf, alt_valid, alt_id, alt_level);
      end
      default: return 1'b0;
    endcase
  endfunction

  // Tree table and path cache port
  fx_tree_read_t tree_read_stage;
  always @(posedge clk) begin
    if (search_cache_tree_read_valid) begin
      tree_read_stage.tree <= tree_tab[search_cache_tree_read_tree];
      tree_read_stage.path <= path_tab[search_cache_tree_read_tree];
    end else begin
      tree_read_stage <= 'x;
    end
    cache_search_tree_read <= tree_read_stage;
    if (search_cache_path_write_valid) begin
      if (tree_tab[search_cache_path_write.tree].version == search_cache_path_write.start_version &&
          !search_cache_path_write.start_busy) begin
        path_tab[search_cache_path_write.tree].version = search_cache_path_write.start_version;
        path_tab[search_cache_path_write.tree].levels  = search_cache_path_write.levels;
      end
    end
  end

  // Node access port
  typedef struct {
    bit valid;
    fx_node_req_t req;
  } pending_req_t;

  typedef struct {
    longint unsigned due;
    int unsigned requester;
    int unsigned id;
    bit error;
  } pending_wake_t;

  pending_req_t  req_stage      [            3];
  pending_wake_t wakes          [            $];
  bit            wake_error_next[NumRequesters];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_search_req_ready <= 1'b0;
      cache_search_rsp_valid <= 1'b0;
      cache_wake_valid <= 1'b0;
      foreach (req_stage[i]) req_stage[i].valid = 1'b0;
    end else begin
      fx_wake_t wake;
      pending_wake_t keep[$];

      // Response for the access accepted four cycles ago
      cache_search_rsp_valid <= req_stage[2].valid;
      cache_search_rsp <= 'x;
      if (req_stage[2].valid) begin
        fx_node_rsp_t rsp;
        int unsigned  id;
        id = req_stage[2].req.id;
        rsp.requester = req_stage[2].req.requester;
        rsp.node = 'x;
        if (!node_mem.exists(id)) begin
          $error("access to node %0d that no tree holds", id);
          errors++;
          rsp.outcome = RspRetry;
        end else if (!resident.exists(id) && ($urandom_range(99) < park_percent)) begin
          pending_wake_t w;
          rsp.outcome = RspParked;
          w.due = cycle + 1 + $urandom_range(40);
          w.requester = req_stage[2].req.requester;
          w.id = id;
          w.error = $urandom_range(99) < error_percent;
          wakes.push_back(w);
        end else if ($urandom_range(99) < retry_percent) begin
          rsp.outcome = RspRetry;
        end else begin
          rsp.outcome = RspHit;
          rsp.node = node_mem[id];
          if (node_fix.exists(id)) begin
            node_mem[id] = node_fix[id];
            node_fix.delete(id);
          end
        end
        cache_search_rsp <= rsp;
      end
      req_stage[2] = req_stage[1];
      req_stage[1] = req_stage[0];
      req_stage[0].valid = search_cache_req_valid && cache_search_req_ready;
      req_stage[0].req = search_cache_req;

      // Wakes that are due
      wake = '0;
      keep.delete();
      foreach (wakes[i]) begin
        if (wakes[i].due <= cycle && (!wake.mask[wakes[i].requester]) &&
            (wake.mask == '0 || wake.error == wakes[i].error)) begin
          wake.mask[wakes[i].requester] = 1'b1;
          wake.error = wakes[i].error;
          if (wakes[i].error) begin
            if (outstanding[wakes[i].requester]) expect_error[wakes[i].requester] = 1'b1;
          end else begin
            resident[wakes[i].id] = 1'b1;
          end
        end else begin
          keep.push_back(wakes[i]);
        end
      end
      wakes = keep;
      cache_wake_valid <= wake.mask != '0;
      cache_wake <= wake;

      cache_search_req_ready <= $urandom_range(99) >= stall_percent;
    end
  end

  // Monitors
  always @(posedge clk) begin
    if (rst_n && search_cache_req_valid && cache_search_req_ready) begin
      int unsigned c;
      c = search_cache_req.requester;
      req_fires++;
      if (!first_req_seen[c]) begin
        first_req_seen[c] = 1'b1;
        first_req_id[c]   = search_cache_req.id;
      end
    end
    // Tree reads of a pass, taken from inside the pipeline because the path
    // write-back reads the tree table as well
    if (rst_n && u_dut.restart_fire) tree_reads[u_dut.restart_ctx]++;
    if (rst_n && u_dut.update_valid &&
        (u_dut.update.action == fx_search_pkg::ActRestart || u_dut.update.fault))
      failed_checks[u_dut.update.ctx]++;
    if (rst_n && u_dut.tree_fault_q) fault_pulses++;
  end

  // Results
  always @(posedge clk) begin
    if (rst_n && search_disp_result_valid && disp_search_result_ready) begin
      int unsigned c;
      fx_result_t  r;
      r = search_disp_result;
      c = r.ctx;
      if (!outstanding[c]) begin
        $error("result for context %0d that has no command", c);
        errors++;
      end else begin
        fx_status_e s;
        logic [63:0] k;
        logic [63:0] v;
        s = expect_status[c];
        k = expect_key[c];
        v = expect_value[c];
        if (expect_error[c]) begin
          s = StatusMemError;
          k = '0;
          v = '0;
        end
        if (r.status != s || r.key != k || r.value != v || r.changed || r.replaced) begin
          $error("ctx %0d op %0h tree %0d key %h upper %h: got %s %h %h, expected %s %h %h", c,
                 started[c].opcode, started[c].tree_a, started[c].key, started[c].upper_key,
                 r.status.name(), r.key, r.value, s.name(), k, v);
          errors++;
        end
        if (expect_fault[c] && !expect_error[c] && tree_reads[c] != expect_reads[c]) begin
          $error("ctx %0d op %0h tree %0d gave up after %0d tree reads, expected %0d", c,
                 started[c].opcode, started[c].tree_a, tree_reads[c], expect_reads[c]);
          errors++;
        end
        if (!expect_fault[c] && failed_checks[c] > restarts_most) restarts_most = failed_checks[c];
        outstanding[c]  = 1'b0;
        last_latency[c] = cycle - start_cycle[c];
        completed++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) disp_search_result_ready <= 1'b0;
    else disp_search_result_ready <= $urandom_range(99) >= backpressure_percent;
  end

  // Command driver
  fx_start_t start_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_search_start_valid <= 1'b0;
    end else begin
      if (disp_search_start_valid && search_disp_start_ready) begin
        int unsigned c;
        c = disp_search_start.ctx;
        start_cycle[c] = cycle;
        tree_reads[c] = 1;
        failed_checks[c] = 0;
        first_req_seen[c] = 1'b0;
        void'(start_queue.pop_front());
      end
      if (start_queue.size() != 0) begin
        disp_search_start_valid <= 1'b1;
        disp_search_start <= start_queue[0];
      end else begin
        disp_search_start_valid <= 1'b0;
        disp_search_start <= 'x;
      end
    end
  end

  function automatic int free_context();
    int unsigned candidates[$];
    for (int c = 0; c < NumContexts; c++) if (!outstanding[c]) candidates.push_back(c);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic send(input int unsigned c, input logic [7:0] opcode, input int unsigned t,
                      input logic [63:0] key, input logic [63:0] upper);
    fx_start_t s;
    s = '0;
    s.ctx = CtxIdWidth'(c);
    s.opcode = opcode;
    s.tree_a = TreeIdWidth'(t);
    s.key = key;
    s.upper_key = upper;
    s.value = {$urandom, $urandom};
    started[c] = s;
    expected(s, expect_status[c], expect_key[c], expect_value[c]);
    expect_error[c] = 1'b0;
    expect_fault[c] = 1'b0;
    if (walk_checks && command_faults(s, expect_reads[c])) begin
      expect_fault[c] = 1'b1;
      expect_status[c] = StatusMemError;
      expect_key[c] = '0;
      expect_value[c] = '0;
      expect_reads[c] = expect_reads[c] * RestartLimit;
      faults_expected++;
    end
    outstanding[c] = 1'b1;
    op_counts[opcode[3:0]]++;
    start_queue.push_back(s);
  endtask

  function automatic logic [63:0] query_key(int unsigned t);
    int unsigned n;
    int unsigned pick;
    n = ref_keys[t].size();
    pick = $urandom_range(99);
    if (n != 0 && pick < 40) return ref_keys[t][$urandom_range(n-1)];
    if (n != 0 && pick < 55) return ref_keys[t][$urandom_range(n-1)] + 1;
    if (n != 0 && pick < 70) return ref_keys[t][$urandom_range(n-1)] - 1;
    if (n != 0 && pick < 80) begin
      // First key or low fence of a leaf, where PRED and SUCC cross leaves
      fx_node_t leaf;
      leaf = node_mem[level_nodes[t][0][$urandom_range(level_nodes[t][0].size()-1)]];
      if (pick < 75) return leaf.entries[0].key;
      return leaf.header.low_fence;
    end
    if (pick < 83) return '0;
    if (pick < 87) return '1;
    if (n != 0 && pick < 90) return ref_keys[t][0];
    if (n != 0 && pick < 94) return ref_keys[t][n-1];
    return random_key();
  endfunction

  task automatic random_op(input int unsigned c, input int unsigned t);
    logic [7:0] opcode;
    logic [63:0] key;
    logic [63:0] upper;
    int unsigned pick;
    pick = $urandom_range(7);
    opcode = (pick == 0) ? OpSearch : (pick == 1) ? OpMin : (pick == 2) ? OpMax :
        (pick == 3) ? OpSucc : (pick == 4) ? OpPred : (pick == 5) ? OpCount :
        (pick == 6) ? OpInsert : OpDelete;
    key = query_key(t);
    upper = query_key(t);
    if (opcode == OpCount) begin
      pick = $urandom_range(9);
      if (pick == 0) begin
        key   = '0;
        upper = '1;
      end else if (pick < 8 && key > upper) begin
        logic [63:0] swap;
        swap  = key;
        key   = upper;
        upper = swap;
      end
    end
    send(c, opcode, t, key, upper);
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (1) begin
      bit busy;
      busy = start_queue.size() != 0;
      foreach (outstanding[c]) busy |= outstanding[c];
      if (!busy) break;
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "commands still outstanding after %0d cycles", limit);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic set_quiet();
    park_percent = 0;
    retry_percent = 0;
    stall_percent = 0;
    error_percent = 0;
    backpressure_percent = 0;
  endtask

  task automatic set_noisy(input bit with_errors);
    park_percent = 30;
    retry_percent = 10;
    stall_percent = 15;
    error_percent = with_errors ? 10 : 0;
    backpressure_percent = 25;
  endtask

  // Random mixes of every command from up to 32 contexts
  task automatic random_phase(input int unsigned ops, input bit with_errors);
    int unsigned sent;
    set_noisy(with_errors);
    resident.delete();
    restarts_most = 0;
    sent = 0;
    while (sent < ops) begin
      int c;
      c = free_context();
      if (c >= 0 && start_queue.size() < 2) begin
        random_op(c, $urandom_range(TestTrees - 1));
        sent++;
      end
      @(posedge clk);
    end
    wait_idle(200000);
    $display("RESTARTS largest count of failed node checks in one pass: %0d (limit %0d)",
             restarts_most, RestartLimit);
  endtask

  // Trees that break the hand-in rules: a root id of another tree, a leaf
  // whose level does not match, and leaves with a lowered high fence or a
  // raised low fence. A command whose descent meets one gives up with
  // MEM_ERROR after the restart limit, and commands elsewhere go on.
  task automatic fault_phase(input int unsigned ops);
    localparam int unsigned ForeignTree = 7;
    localparam int unsigned LevelTree = 2;
    localparam int unsigned FenceTree = 3;
    fx_tree_entry_t saved_entry;
    int unsigned broken[$];
    fx_node_t saved_nodes[int unsigned];
    int unsigned leaf;
    int unsigned pulses;
    int unsigned expected;
    logic [63:0] key;
    fx_node_t n;
    int unsigned sent;

    set_quiet();
    u_dut.u_fx_search_checker.hand_in_rules_kept = 1'b0;
    walk_checks = 1'b1;
    pulses = fault_pulses;
    expected = faults_expected;

    // Root id of another tree of the same height
    saved_entry = tree_tab[ForeignTree];
    tree_tab[ForeignTree].root = tree_tab[FenceTree].root;

    // Leaf with a level that does not match
    leaf = level_nodes[LevelTree][0][$urandom_range(level_nodes[LevelTree][0].size()-1)];
    saved_nodes[leaf] = node_mem[leaf];
    node_mem[leaf].header.level = 3'd1;
    broken.push_back(leaf);

    // Lowered high fence: the key goes right and fails the neighbour's low fence
    leaf = level_nodes[FenceTree][0][$urandom_range(level_nodes[FenceTree][0].size()-2)];
    saved_nodes[leaf] = node_mem[leaf];
    n = node_mem[leaf];
    node_mem[leaf].header.high_fence = n.entries[n.header.fill/2].key;
    broken.push_back(leaf);

    // Raised low fence
    leaf = level_nodes[FenceTree][0][1+$urandom_range(level_nodes[FenceTree][0].size()-2)];
    if (!saved_nodes.exists(leaf)) begin
      saved_nodes[leaf] = node_mem[leaf];
      n = node_mem[leaf];
      node_mem[leaf].header.low_fence = n.entries[n.header.fill/2].key;
      broken.push_back(leaf);
    end

    // A hand-in starts a new structure version with no cached path
    foreach (tree_tab[t]) begin
      if (t == ForeignTree || t == LevelTree || t == FenceTree) begin
        tree_tab[t].version++;
        path_tab[t] = '0;
      end
    end

    // One command at a time: exactly 64 failed checks and one pulse each
    send(3, OpSearch, ForeignTree, query_key(ForeignTree), '0);
    wait_idle(20000);
    $display("FAULT SEARCH with a foreign root gave up after %0d cycles", last_latency[3]);
    n = node_mem[broken[0]];
    send(3, OpSearch, LevelTree, n.entries[0].key, '0);
    wait_idle(20000);
    n = node_mem[broken[1]];
    send(3, OpInsert, FenceTree, n.entries[n.header.fill-1].key, '0);
    wait_idle(20000);
    send(3, OpCount, ForeignTree, '0, '1);
    wait_idle(20000);
    if (fault_pulses - pulses != 4 || faults_expected - expected != 4) begin
      $error("directed faults: %0d pulses, %0d expected by the model, 4 sent",
             fault_pulses - pulses, faults_expected - expected);
      errors++;
    end

    // Every command from 32 contexts, on broken and well-formed trees
    set_noisy(1'b0);
    resident.delete();
    sent = 0;
    while (sent < ops) begin
      int c;
      int unsigned t;
      c = free_context();
      if (c >= 0 && start_queue.size() < 2) begin
        t = ($urandom_range(1) == 0) ? $urandom_range(TestTrees - 1) :
            (($urandom_range(2) == 0) ? ForeignTree : ($urandom_range(1) ? LevelTree : FenceTree));
        random_op(c, t);
        sent++;
      end
      @(posedge clk);
    end
    wait_idle(400000);
    $display("FAULT %0d commands gave up, %0d predicted by the node-check model, of %0d sent",
             fault_pulses - pulses, faults_expected - expected, ops + 4);
    if (fault_pulses - pulses != faults_expected - expected) begin
      $error("%0d give-up pulses, %0d commands predicted to give up", fault_pulses - pulses,
             faults_expected - expected);
      errors++;
    end

    // Hand the well-formed trees back
    tree_tab[ForeignTree] = saved_entry;
    foreach (saved_nodes[id]) node_mem[id] = saved_nodes[id];
    foreach (tree_tab[t]) begin
      if (t == ForeignTree || t == LevelTree || t == FenceTree) begin
        tree_tab[t].version++;
        path_tab[t] = '0;
      end
    end
    walk_checks = 1'b0;
    u_dut.u_fx_search_checker.hand_in_rules_kept = 1'b1;
  endtask

  // Idle SEARCH of a resident depth-four tree from the root
  task automatic latency_phase();
    longint unsigned worst;
    set_quiet();
    worst = 0;
    for (int i = 0; i < 20; i++) begin
      path_tab[DeepTree].version = tree_tab[DeepTree].version - 1;
      send(0, OpSearch, DeepTree, query_key(DeepTree), '0);
      wait_idle(1000);
      if (first_req_id[0] != tree_tab[DeepTree].root) begin
        $error("depth-four lookup did not start at the root");
        errors++;
      end
      if (last_latency[0] > worst) worst = last_latency[0];
    end
    $display(
        "LATENCY resident depth-four SEARCH, start handshake to result valid: %0d cycles (limit %0d)",
        worst, LatencyLimitDepthFour);
    if (worst > LatencyLimitDepthFour) begin
      $error("depth-four latency %0d over %0d cycles", worst, LatencyLimitDepthFour);
      errors++;
    end
  endtask

  // 32 contexts of resident lookups keep the node port busy every cycle
  task automatic throughput_phase();
    longint unsigned first;
    longint unsigned span;
    int unsigned fires;
    int unsigned rounds;
    set_quiet();
    rounds = 40;
    fires  = req_fires;
    first  = cycle;
    for (int r = 0; r < rounds; r++) begin
      for (int c = 0; c < NumContexts; c++) begin
        while (outstanding[c] || start_queue.size() > 1) @(posedge clk);
        send(c, OpSearch, DeepTree, query_key(DeepTree), '0);
      end
    end
    wait_idle(100000);
    span  = cycle - first;
    fires = req_fires - fires;
    $display("THROUGHPUT %0d node accesses in %0d cycles with 32 contexts (%0d per 100 cycles)",
             fires, span, fires * 100 / span);
    if (fires * 100 < span * 90) begin
      $error("node port use below 90 percent");
      errors++;
    end
  endtask

  // Cached path start, and stale or busy entries that must be ignored
  task automatic path_phase();
    int unsigned leaf;
    fx_node_t node;
    set_quiet();
    send(1, OpSearch, PathTree, ref_keys[PathTree][20], '0);
    wait_idle(1000);
    leaf = path_tab[PathTree].levels[0].id;
    if (!path_tab[PathTree].levels[0].valid || path_tab[PathTree].version != tree_tab[PathTree].version) begin
      $error("no path written back by a SEARCH");
      errors++;
    end
    node = node_mem[leaf];
    send(1, OpSearch, PathTree, node.entries[node.header.fill-1].key, '0);
    wait_idle(1000);
    if (first_req_id[1] != leaf) begin
      $error("SEARCH inside the cached leaf started at node %0d, not %0d", first_req_id[1], leaf);
      errors++;
    end
    $display("PATH cached-leaf SEARCH latency %0d cycles", last_latency[1]);

    // Stale version
    tree_tab[PathTree].version++;
    send(1, OpSearch, PathTree, node.entries[0].key, '0);
    wait_idle(1000);
    if (first_req_id[1] != tree_tab[PathTree].root) begin
      $error("stale path entry used");
      errors++;
    end

    // Change in progress
    send(1, OpSearch, PathTree, node.entries[0].key, '0);
    wait_idle(1000);
    if (first_req_id[1] != leaf) begin
      $error("fresh path entry not used");
      errors++;
    end
    tree_tab[PathTree].busy = 1;
    send(1, OpSearch, PathTree, node.entries[0].key, '0);
    wait_idle(1000);
    if (first_req_id[1] != tree_tab[PathTree].root) begin
      $error("path entry used while a change was in progress");
      errors++;
    end
    tree_tab[PathTree].busy = 0;

    // Pass one of INSERT and DELETE starts from the cached leaf and writes
    // the path back like SEARCH
    path_tab[PathTree].version = tree_tab[PathTree].version - 1;
    send(1, OpInsert, PathTree, node.entries[1].key, '0);
    wait_idle(1000);
    if (first_req_id[1] != tree_tab[PathTree].root || !path_tab[PathTree].levels[0].valid ||
        path_tab[PathTree].version != tree_tab[PathTree].version) begin
      $error("INSERT lookup did not descend from the root and write its path back");
      errors++;
    end
    send(1, OpDelete, PathTree, node.entries[0].key + 1, '0);
    wait_idle(1000);
    if (first_req_id[1] != path_tab[PathTree].levels[0].id) begin
      $error("DELETE lookup inside the cached leaf started at node %0d", first_req_id[1]);
      errors++;
    end
    send(1, OpInsert, PathTree, node.entries[2].key, '0);
    wait_idle(1000);
    if (first_req_id[1] != path_tab[PathTree].levels[0].id) begin
      $error("INSERT lookup inside the cached leaf started at node %0d", first_req_id[1]);
      errors++;
    end

    // Key outside every cached level
    send(1, OpSearch, PathTree, '1, '0);
    wait_idle(1000);
    if (path_tab[PathTree].levels[2].valid == 1'b0) begin
      $error("height-three path has no level 2");
      errors++;
    end
  endtask

  // Right-link move and restarts of a point lookup
  task automatic race_phase();
    int unsigned parent;
    int unsigned slot;
    int unsigned left;
    int unsigned right;
    logic [63:0] key;
    fx_node_t saved;
    fx_node_t changed;
    set_quiet();

    // Parent routes the key one node too far left, as after a split
    parent = level_nodes[PathTree][1][0];
    saved = node_mem[parent];
    slot = 1;
    left = saved.entries[0].value[31:0];
    right = saved.entries[1].value[31:0];
    key = node_mem[right].entries[0].key;
    changed = saved;
    changed.entries[1].key = key + 1;
    node_mem[parent] = changed;
    tree_tab[PathTree].version++;
    send(2, OpSearch, PathTree, key, '0);
    wait_idle(1000);
    node_mem[parent] = saved;
    $display("RACE right-link move key %h: %0d cycles", key, last_latency[2]);
    if (last_latency[2] < 8 * (tree_tab[PathTree].height + 1)) begin
      $error("no right-link move seen");
      errors++;
    end

    // Dead leaf on the first visit
    $display("RACE dead leaf at cycle %0d", cycle);
    tree_tab[PathTree].version++;
    changed = node_mem[left];
    changed.header.flags.dead = 1'b1;
    node_fix[left] = node_mem[left];
    node_mem[left] = changed;
    send(2, OpSearch, PathTree, node_mem[left].entries[3].key, '0);
    wait_idle(1000);
    if (tree_reads[2] != 2) begin
      $error("dead node gave %0d tree reads, expected 2", tree_reads[2]);
      errors++;
    end

    // Low fence above the key on the first visit
    $display("RACE fence at cycle %0d", cycle);
    tree_tab[PathTree].version++;
    changed = node_mem[right];
    changed.header.low_fence = changed.entries[5].key;
    node_fix[right] = node_mem[right];
    node_mem[right] = changed;
    send(2, OpSearch, PathTree, node_mem[right].entries[2].key, '0);
    wait_idle(1000);
    if (tree_reads[2] != 2) begin
      $error("fence miss gave %0d tree reads, expected 2", tree_reads[2]);
      errors++;
    end

    // Wrong level on the first visit
    tree_tab[PathTree].version++;
    changed = node_mem[parent];
    changed.header.level = 3'd5;
    node_fix[parent] = node_mem[parent];
    node_mem[parent] = changed;
    send(2, OpSearch, PathTree, node_mem[right].entries[7].key + 1, '0);
    wait_idle(1000);
    if (tree_reads[2] != 2) begin
      $error("level mismatch gave %0d tree reads, expected 2", tree_reads[2]);
      errors++;
    end
  endtask

  // Keys of the subtree below a node, from its first or its last leaf
  function automatic fx_node_t edge_leaf(int unsigned id, bit last);
    fx_node_t n;
    n = node_mem[id];
    while (n.header.level != 0) begin
      n = node_mem[n.entries[last ? n.header.fill - 1 : 0].value[31:0]];
    end
    return n;
  endfunction

  // A parent entry is removed and its child count added to the entry before
  // it, so that child is reached only by its left neighbour's right link. No
  // lookup may fail a check, and each must return what the reference map
  // gives, PRED and COUNT among them.
  task automatic link_phase(input int unsigned t, input int unsigned level, input int unsigned ops);
    int unsigned candidates[$];
    int unsigned parent;
    int unsigned slot;
    int unsigned pulses;
    int unsigned sent;
    fx_node_t saved;
    fx_node_t changed;
    fx_node_t left_last;
    fx_node_t right_first;
    logic [63:0] near[$];

    foreach (level_nodes[t][level+1][i]) begin
      if (node_mem[level_nodes[t][level+1][i]].header.fill >= 3)
        candidates.push_back(level_nodes[t][level+1][i]);
    end
    if (candidates.size() == 0) $fatal(1, "tree %0d has no parent of three at level %0d", t, level + 1);
    parent = candidates[$urandom_range(candidates.size() - 1)];
    saved = node_mem[parent];
    slot = 1 + $urandom_range(saved.header.fill - 3);
    changed = saved;
    for (int e = slot; e + 1 < NodeEntries; e++) changed.entries[e] = saved.entries[e+1];
    changed.entries[NodeEntries-1] = '0;
    changed.header.fill = saved.header.fill - 1;
    changed.entries[slot-1].value[63:32] =
        saved.entries[slot-1].value[63:32] + saved.entries[slot].value[63:32];
    node_mem[parent] = changed;
    tree_tab[t].version++;
    path_tab[t] = '0;

    left_last = edge_leaf(saved.entries[slot-1].value[31:0], 1'b1);
    right_first = edge_leaf(saved.entries[slot].value[31:0], 1'b0);
    near = '{left_last.entries[left_last.header.fill-1].key, right_first.entries[0].key,
             right_first.header.low_fence, right_first.entries[right_first.header.fill-1].key};
    for (int i = 0; i < 4; i++) begin
      near.push_back(near[i] + 1);
      near.push_back(near[i] - 1);
    end

    set_quiet();
    u_dut.u_fx_search_checker.hand_in_rules_kept = 1'b0;
    pulses = fault_pulses;

    // The case of a PRED whose key is the first one past the link, alone and
    // after a SEARCH of the same leaf
    send(4, OpPred, t, right_first.entries[0].key, '0);
    wait_idle(2000);
    send(4, OpSearch, t, right_first.entries[right_first.header.fill/2].key, '0);
    wait_idle(2000);
    send(4, OpPred, t, right_first.entries[0].key, '0);
    wait_idle(2000);
    send(4, OpCount, t, ref_keys[t][0], right_first.entries[0].key);
    wait_idle(2000);

    set_noisy(1'b0);
    resident.delete();
    sent = 0;
    while (sent < ops) begin
      int c;
      c = free_context();
      if (c >= 0 && start_queue.size() < 2) begin
        if ($urandom_range(1)) begin
          random_op(c, t);
        end else begin
          logic [7:0] opcode;
          logic [63:0] key;
          logic [63:0] upper;
          int unsigned pick;
          pick = $urandom_range(3);
          opcode = (pick == 0) ? OpPred : (pick == 1) ? OpSucc : (pick == 2) ? OpCount : OpSearch;
          key = near[$urandom_range(near.size() - 1)];
          upper = $urandom_range(1) ? near[$urandom_range(near.size() - 1)] : query_key(t);
          if (key > upper) begin
            logic [63:0] swap;
            swap  = key;
            key   = upper;
            upper = swap;
          end
          send(c, opcode, t, key, upper);
        end
        sent++;
      end
      @(posedge clk);
    end
    wait_idle(200000);
    $display("LINK tree %0d: entry %0d of level-%0d node %0d removed, %0d commands, %0d gave up",
             t, slot, level + 1, parent, ops + 4, fault_pulses - pulses);
    if (fault_pulses != pulses) begin
      $error("%0d commands gave up on a tree whose only fault is a missing parent entry",
             fault_pulses - pulses);
      errors++;
    end

    node_mem[parent] = saved;
    tree_tab[t].version++;
    path_tab[t] = '0;
    u_dut.u_fx_search_checker.hand_in_rules_kept = 1'b1;
  endtask

  initial begin
    int unsigned random_ops;
    int unsigned sizes[TestTrees];
    int unsigned heights[TestTrees];
    bit tall;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    completed = 0;
    req_fires = 0;
    next_node_id = 5 + $urandom_range(100);
    foreach (outstanding[c]) outstanding[c] = 1'b0;
    walk_checks = 1'b0;
    faults_expected = 0;
    fault_pulses = 0;
    foreach (first_req_seen[c]) first_req_seen[c] = 1'b0;
    foreach (tree_tab[t]) begin
      tree_tab[t] = '0;
      tree_tab[t].root = NodeNone;
      path_tab[t] = '0;
    end
    if (!$value$plusargs("OPS=%d", random_ops)) random_ops = 3000;
    tall = !$test$plusargs("NO_TALL");

    // Tree shapes
    sizes = '{
        0,
        1 + $urandom_range(29),
        31 + $urandom_range(500),
        500 + $urandom_range(3000),
        7000 + $urandom_range(4000),
        102000,
        1 + $urandom_range(29),
        460 + $urandom_range(100),
        700 + $urandom_range(2000)
    };
    heights = '{0, 1, 2, 3, 4, 5, 1, 3, 3};
    if (!tall) begin
      sizes[TallTree]   = 7000;
      heights[TallTree] = 4;
    end
    for (int t = 0; t < TestTrees; t++) begin
      make_keys(t, sizes[t], (t == EdgeTree || t == 7) ? 1 : (t == 2 ? 2 : 0));
      build_tree(t, heights[t]);
      $display("TREE %0d keys %0d height %0d root %0d", t, ref_keys[t].size(), tree_tab[t].height,
               tree_tab[t].root);
    end
    if (ref_keys[EmptyTree].size() != 0 || tree_tab[EmptyTree].height != 0)
      $fatal(1, "tree 0 must be empty");
    set_quiet();

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    latency_phase();
    throughput_phase();
    path_phase();
    race_phase();
    link_phase(PathTree, 0, random_ops / 8);
    link_phase(DeepTree, 0, random_ops / 8);
    link_phase(DeepTree, 1, random_ops / 8);
    random_phase(random_ops, 1'b0);
    random_phase(random_ops / 4, 1'b1);
    fault_phase(random_ops / 4);

    $display(
        "completed %0d commands: SEARCH %0d MIN %0d MAX %0d SUCC %0d PRED %0d COUNT %0d INSERT %0d DELETE %0d",
        completed, op_counts[OpSearch], op_counts[OpMin], op_counts[OpMax], op_counts[OpSucc],
        op_counts[OpPred], op_counts[OpCount], op_counts[OpInsert], op_counts[OpDelete]);
    if (errors == 0 && completed >= 2 * (random_ops / 4) + random_ops && fault_pulses > 4)
      $display("PASSED tb_fx_search");
    else $error("FAILED with %0d errors, %0d commands completed", errors, completed);
    $finish;
  end

  initial begin
    wait (cycle == WatchdogCycles);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
