// Unit testbench of the scan and set engine
module tb_fx_scanset;
  import fx_pkg::*;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [ValueWidth-1:0] value_t;

  localparam longint unsigned WatchdogCycles = 40000000;
  localparam longint unsigned OpCycleLimit = 3000000;
  localparam int unsigned AllocBase = 32'h0100_0000;
  localparam int unsigned MinOps = 200;
  localparam int unsigned EmptyTree = 0;
  localparam int unsigned FirstOutputTree = 40;
  localparam int unsigned CachePipe = 4;
  localparam key_t KeyMax = '1;
  localparam int unsigned PairBytesTb = 16;

  logic clk;
  logic rst_n;

  logic                   disp_scan_start_valid;
  fx_start_t              disp_scan_start;
  logic                   scan_disp_start_ready;
  logic                   scan_disp_result_valid;
  fx_result_t             scan_disp_result;
  logic                   disp_scan_result_ready;
  logic                   scan_cache_tree_read_valid;
  logic [TreeIdWidth-1:0] scan_cache_tree_read_tree;
  fx_tree_read_t          cache_scan_tree_read;
  logic                   scan_cache_tree_update_valid;
  fx_tree_update_t        scan_cache_tree_update;
  logic                   scan_cache_req_valid;
  fx_node_req_t           scan_cache_req;
  logic                   cache_scan_req_ready;
  logic                   cache_scan_rsp_valid;
  fx_node_rsp_t           cache_scan_rsp;
  logic                   cache_wake_valid;
  fx_wake_t               cache_wake;
  logic                   scan_mem_out_valid;
  fx_scan_write_t         scan_mem_out;
  logic                   mem_scan_out_ready;
  logic                   mem_scan_out_done_valid;
  logic                   mem_scan_out_done_error;
  logic                   scan_mem_node_valid;
  fx_writeback_t          scan_mem_node;
  logic                   mem_scan_node_ready;
  logic                   mem_scan_node_idle;
  logic                   scan_mem_reserve_valid;
  logic [NodeIdWidth-1:0] scan_mem_reserve_count;
  logic                   mem_scan_reserve_ok;
  logic                   scan_mem_unreserve_valid;
  logic [NodeIdWidth-1:0] scan_mem_unreserve_count;
  logic                   scan_mem_alloc_valid;
  logic                   mem_scan_alloc_ready;
  logic [NodeIdWidth-1:0] mem_scan_alloc_id;
  fx_fatal_t              scan_fe_fatal;
  logic                   scan_fe_tree_fault;

  fx_scanset u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .disp_scan_start_valid       (disp_scan_start_valid),
      .disp_scan_start             (disp_scan_start),
      .scan_disp_start_ready       (scan_disp_start_ready),
      .scan_disp_result_valid      (scan_disp_result_valid),
      .scan_disp_result            (scan_disp_result),
      .disp_scan_result_ready      (disp_scan_result_ready),
      .scan_cache_tree_read_valid  (scan_cache_tree_read_valid),
      .scan_cache_tree_read_tree   (scan_cache_tree_read_tree),
      .cache_scan_tree_read        (cache_scan_tree_read),
      .scan_cache_tree_update_valid(scan_cache_tree_update_valid),
      .scan_cache_tree_update      (scan_cache_tree_update),
      .scan_cache_req_valid        (scan_cache_req_valid),
      .scan_cache_req              (scan_cache_req),
      .cache_scan_req_ready        (cache_scan_req_ready),
      .cache_scan_rsp_valid        (cache_scan_rsp_valid),
      .cache_scan_rsp              (cache_scan_rsp),
      .cache_wake_valid            (cache_wake_valid),
      .cache_wake                  (cache_wake),
      .scan_mem_out_valid          (scan_mem_out_valid),
      .scan_mem_out                (scan_mem_out),
      .mem_scan_out_ready          (mem_scan_out_ready),
      .mem_scan_out_done_valid     (mem_scan_out_done_valid),
      .mem_scan_out_done_error     (mem_scan_out_done_error),
      .scan_mem_node_valid         (scan_mem_node_valid),
      .scan_mem_node               (scan_mem_node),
      .mem_scan_node_ready         (mem_scan_node_ready),
      .mem_scan_node_idle          (mem_scan_node_idle),
      .scan_mem_reserve_valid      (scan_mem_reserve_valid),
      .scan_mem_reserve_count      (scan_mem_reserve_count),
      .mem_scan_reserve_ok         (mem_scan_reserve_ok),
      .scan_mem_unreserve_valid    (scan_mem_unreserve_valid),
      .scan_mem_unreserve_count    (scan_mem_unreserve_count),
      .scan_mem_alloc_valid        (scan_mem_alloc_valid),
      .mem_scan_alloc_ready        (mem_scan_alloc_ready),
      .mem_scan_alloc_id           (mem_scan_alloc_id),
      .scan_fe_fatal               (scan_fe_fatal),
      .scan_fe_tree_fault          (scan_fe_tree_fault)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors = 0;
  int unsigned completed = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Node images, tree table and reference maps
  // ---------------------------------------------------------------------------
  fx_node_t                     node_mem    [int unsigned];
  logic     [  NodeIdWidth-1:0] tree_root   [NumTrees];
  logic     [  HeightWidth-1:0] tree_height [NumTrees];
  value_t                       ref_map     [NumTrees][key_t];
  int unsigned                  next_node_id = 16;

  // Keys of a tree's reference map in increasing order
  function automatic void tree_keys(int unsigned tree, ref key_t keys[$]);
    key_t k;
    keys.delete();
    if (ref_map[tree].first(k)) begin
      do keys.push_back(k); while (ref_map[tree].next(k));
    end
  endfunction

  // Smallest item count from which r levels can be built, the top one a root
  function automatic longint unsigned level_need(int unsigned r, bit leaf);
    longint unsigned need;
    need = leaf ? 1 : 2;
    for (int unsigned i = 1; i < r; i++) need = (need < 2 ? 2 : need) * MinFill;
    return need;
  endfunction

  function automatic longint unsigned level_cap(int unsigned r);
    longint unsigned cap = 1;
    for (int unsigned i = 0; i < r; i++) cap = cap * NodeEntries;
    return cap;
  endfunction

  // Random node sizes for m items on a level with r levels to the root
  function automatic void partition(longint unsigned m, int unsigned r, ref int unsigned sizes[$]);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned k;
    longint unsigned extra;
    sizes.delete();
    if (r == 1) begin
      if (m > NodeEntries) $fatal(1, "root of %0d items", m);
      sizes.push_back(m);
      return;
    end
    lo = (m + NodeEntries - 1) / NodeEntries;
    if (lo < level_need(r - 1, 0)) lo = level_need(r - 1, 0);
    hi = m / MinFill;
    if (hi > level_cap(r - 1)) hi = level_cap(r - 1);
    if (lo > hi) $fatal(1, "no shape for %0d items below %0d levels", m, r);
    k = lo + ({$urandom, $urandom} % (hi - lo + 1));
    extra = m - MinFill * k;
    for (longint unsigned i = 0; i < k; i++) begin
      longint unsigned rest = k - i - 1;
      longint unsigned add_lo = (extra > (NodeEntries - MinFill) * rest) ?
          extra - (NodeEntries - MinFill) * rest : 0;
      longint unsigned add_hi = (extra < NodeEntries - MinFill) ? extra : NodeEntries - MinFill;
      longint unsigned add = add_lo + ($urandom % (add_hi - add_lo + 1));
      sizes.push_back(MinFill + add);
      extra -= add;
    end
  endfunction

  function automatic int unsigned height_for(longint unsigned n);
    int unsigned h = 1;
    while (level_cap(h) < n) h++;
    while (level_need(h + 1, 1) <= n && h < 4 && $urandom_range(1)) h++;
    return h;
  endfunction

  // Builds a tree image from the tree's reference map with the given height
  function automatic void build_tree(int unsigned tree, int unsigned height);
    key_t keys[$];
    value_t vals[$];
    fx_node_t level_nodes[$];
    int unsigned level_ids[$];
    fx_node_t upper_nodes[$];
    int unsigned upper_ids[$];
    int unsigned sizes[$];
    int unsigned next;

    tree_keys(tree, keys);
    foreach (keys[i]) vals.push_back(ref_map[tree][keys[i]]);
    if (keys.size() == 0) begin
      tree_root[tree] = NodeNone;
      tree_height[tree] = 0;
      return;
    end
    if (keys.size() < level_need(height, 1) || keys.size() > level_cap(height))
      $fatal(1, "tree %0d: %0d keys do not fit height %0d", tree, keys.size(), height);

    // Leaves with fences placed anywhere between neighbouring keys
    partition(keys.size(), height, sizes);
    next = 0;
    foreach (sizes[i]) begin
      fx_node_t n = '0;
      n.header.level = 0;
      n.header.tree = tree;
      n.header.fill = sizes[i];
      n.header.count = sizes[i];
      for (int unsigned j = 0; j < sizes[i]; j++) begin
        n.entries[j].key = keys[next];
        n.entries[j].value = vals[next];
        next++;
      end
      if (i == 0) begin
        n.header.flags.low_inf = 1'b1;
        n.header.low_fence = flagged_fence();
      end else begin
        key_t left = level_nodes[i-1].entries[sizes[i-1]-1].key;
        key_t first = n.entries[0].key;
        key_t sep = first;
        if ($urandom_range(1)) sep = left + 1 + ({$urandom, $urandom} % (first - left));
        n.header.low_fence = sep;
        level_nodes[i-1].header.high_fence = sep;
      end
      level_nodes.push_back(n);
      level_ids.push_back(next_node_id++);
    end
    level_nodes[level_nodes.size()-1].header.flags.high_inf = 1'b1;
    level_nodes[level_nodes.size()-1].header.high_fence = flagged_fence();

    for (int unsigned level = 0; level < height; level++) begin
      // Right links, then memory
      foreach (level_nodes[i]) begin
        level_nodes[i].header.right = (i + 1 < level_nodes.size()) ? level_ids[i+1] : NodeNone;
        node_mem[level_ids[i]] = level_nodes[i];
      end
      if (level + 1 == height) break;

      // Parents over the nodes of this level
      partition(level_nodes.size(), height - level - 1, sizes);
      upper_nodes.delete();
      upper_ids.delete();
      next = 0;
      foreach (sizes[i]) begin
        fx_node_t p = '0;
        p.header.level = level + 1;
        p.header.tree = tree;
        p.header.fill = sizes[i];
        for (int unsigned j = 0; j < sizes[i]; j++) begin
          fx_node_t c = level_nodes[next];
          p.entries[j].key = c.header.low_fence;
          p.entries[j].value = {c.header.count, level_ids[next]};
          p.header.count += c.header.count;
          if (j == 0) begin
            p.header.low_fence = c.header.low_fence;
            p.header.flags.low_inf = c.header.flags.low_inf;
          end
          p.header.high_fence = c.header.high_fence;
          p.header.flags.high_inf = c.header.flags.high_inf;
          next++;
        end
        upper_nodes.push_back(p);
        upper_ids.push_back(next_node_id++);
      end
      level_nodes = upper_nodes;
      level_ids = upper_ids;
    end
    tree_root[tree] = level_ids[0];
    tree_height[tree] = height;
  endfunction

  function automatic key_t random_key(key_t lo, key_t span);
    key_t r = {$urandom, $urandom};
    if (span == '0) return r;
    return lo + (r % span);
  endfunction

  // Bytes of a fence whose infinity flag is set. The hand-in rules give them
  // no value, so software may leave anything there, INT64_MIN among others.
  function automatic key_t flagged_fence();
    case ($urandom_range(4))
      0: return '0;
      1: return KeyMax;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7fff_ffff_ffff_ffff;
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // Fills a tree with n distinct random keys in [lo, lo + span) and builds it
  function automatic void make_tree(int unsigned tree, int unsigned n, key_t lo, key_t span,
                                    int unsigned height = 0);
    int unsigned guard = 0;
    ref_map[tree].delete();
    while (ref_map[tree].num() < n && guard < 50 * n + 100) begin
      ref_map[tree][random_key(lo, span)] = {$urandom, $urandom};
      guard++;
    end
    if (height == 0) height = height_for(ref_map[tree].num());
    while (height > 1 && ref_map[tree].num() < level_need(height, 1)) height--;
    while (ref_map[tree].num() > level_cap(height)) height++;
    build_tree(tree, height);
  endfunction

  // Copies keys of another tree into this one, with some fresh keys and values
  function automatic void make_related(int unsigned tree, int unsigned from, int unsigned keep_percent,
                                       int unsigned extra, key_t lo, key_t span);
    key_t from_keys[$];
    tree_keys(from, from_keys);
    ref_map[tree].delete();
    foreach (from_keys[i]) begin
      if ($urandom_range(99) < keep_percent) ref_map[tree][from_keys[i]] = {$urandom, $urandom};
    end
    for (int unsigned i = 0; i < extra; i++) ref_map[tree][random_key(lo, span)] = {$urandom, $urandom};
    build_tree(tree, height_for(ref_map[tree].num()));
  endfunction

  function automatic void clear_tree(int unsigned tree);
    ref_map[tree].delete();
    tree_root[tree] = NodeNone;
    tree_height[tree] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tree table model: reads answered two cycles later, set_root applied
  // ---------------------------------------------------------------------------
  logic                   table_read_q;
  logic [TreeIdWidth-1:0] table_tree_q;
  int unsigned            tree_updates = 0;
  fx_tree_update_t        last_update;

  always @(posedge clk) begin
    table_read_q <= scan_cache_tree_read_valid;
    table_tree_q <= scan_cache_tree_read_tree;
    if (table_read_q) begin
      fx_tree_read_t r;
      r = '0;
      r.tree.root = tree_root[table_tree_q];
      r.tree.height = tree_height[table_tree_q];
      r.tree.version = $urandom;
      r.tree.pin = $urandom_range(1);
      r.path.version = $urandom;
      cache_scan_tree_read <= r;
    end else begin
      cache_scan_tree_read <= 'x;
    end
    if (scan_cache_tree_update_valid) begin
      tree_updates++;
      last_update = scan_cache_tree_update;
      if (!scan_cache_tree_update.set_root || scan_cache_tree_update.begin_change ||
          scan_cache_tree_update.end_change)
        fail("tree update other than set_root");
      tree_root[scan_cache_tree_update.tree] = scan_cache_tree_update.root;
      tree_height[scan_cache_tree_update.tree] = scan_cache_tree_update.height;
    end
  end

  // ---------------------------------------------------------------------------
  // Cache model: responses four cycles after each accepted request
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    int unsigned requester;
    bit error;
  } wake_t;

  int unsigned      park_percent = 0;
  int unsigned      retry_percent = 0;
  int unsigned      stall_percent = 0;
  int unsigned      wake_noise_percent = 0;
  int unsigned      wake_delay_max = 30;
  bit               bad_node      [int unsigned];
  bit               bad_armed = 0;
  bit               bad_arm_on_reserve = 0;
  int unsigned      bad_hits = 0;
  fx_node_rsp_t     rsp_pipe      [CachePipe];
  logic             rsp_pipe_valid[CachePipe];
  wake_t            wake_q        [$];
  int unsigned      node_reads = 0;
  int unsigned      parked_out    [NumRequesters];

  assign cache_scan_rsp_valid = rsp_pipe_valid[CachePipe-1];
  assign cache_scan_rsp = rsp_pipe[CachePipe-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < CachePipe; s++) rsp_pipe_valid[s] <= 1'b0;
      cache_scan_req_ready <= 1'b0;
      cache_wake_valid <= 1'b0;
      cache_wake <= '0;
      wake_q.delete();
    end else begin
      fx_node_rsp_t rsp;
      logic [NumRequesters-1:0] mask;
      bit wake_error;
      bit any;

      for (int s = CachePipe - 1; s > 0; s--) begin
        rsp_pipe_valid[s] <= rsp_pipe_valid[s-1];
        rsp_pipe[s] <= rsp_pipe[s-1];
      end
      rsp_pipe_valid[0] <= 1'b0;
      rsp_pipe[0] <= 'x;

      if (scan_cache_req_valid && cache_scan_req_ready) begin
        automatic int unsigned roll = $urandom_range(99);
        automatic int unsigned id = scan_cache_req.id;
        rsp = '0;
        rsp.requester = scan_cache_req.requester;
        if (scan_cache_req.kind != AccessRead) fail("node access not a read");
        if (scan_cache_req.requester < RequesterScansetBase) fail("requester outside 48 to 63");
        node_reads++;
        if (bad_armed && bad_node.exists(id)) begin
          wake_t w;
          rsp.outcome = RspParked;
          w.due = cycle + CachePipe - 1 + 1 + $urandom_range(wake_delay_max);
          w.requester = scan_cache_req.requester;
          w.error = 1'b1;
          wake_q.push_back(w);
          bad_hits++;
        end else if (roll < retry_percent) begin
          rsp.outcome = RspRetry;
          rsp.node = 'x;
        end else if (roll < retry_percent + park_percent) begin
          wake_t w;
          rsp.outcome = RspParked;
          rsp.node = 'x;
          w.due = cycle + CachePipe - 1 + (($urandom_range(19) == 0) ? 0 :
              1 + $urandom_range(wake_delay_max));
          w.requester = scan_cache_req.requester;
          w.error = 1'b0;
          wake_q.push_back(w);
        end else begin
          rsp.outcome = RspHit;
          if (!node_mem.exists(id)) begin
            fail($sformatf("read of unknown node %0d", id));
            rsp.node = 'x;
          end else begin
            rsp.node = node_mem[id];
          end
        end
        rsp_pipe_valid[0] <= 1'b1;
        rsp_pipe[0] <= rsp;
      end

      cache_scan_req_ready <= $urandom_range(99) >= stall_percent;

      // Wakes due now with one error flag, plus wakes of other requesters
      mask = '0;
      any = 0;
      wake_error = 0;
      for (int i = 0; i < wake_q.size(); i++) begin
        if (wake_q[i].due <= cycle && (!any || wake_q[i].error == wake_error)) begin
          wake_error = wake_q[i].error;
          any = 1;
          mask[wake_q[i].requester] = 1'b1;
          wake_q.delete(i);
          i--;
        end
      end
      if (any || $urandom_range(99) < wake_noise_percent) begin
        if (!any) wake_error = $urandom_range(1);
        mask[RequesterScansetBase-1:0] = {$urandom, $urandom};
        cache_wake_valid <= 1'b1;
        cache_wake.error <= wake_error;
        cache_wake.mask <= mask;
      end else begin
        cache_wake_valid <= 1'b0;
        cache_wake <= 'x;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan output memory: random backpressure, in-order responses, errors
  // ---------------------------------------------------------------------------
  logic [7:0]      host_bytes        [longint unsigned];
  int unsigned     out_stall_percent = 0;
  int unsigned     out_error_percent = 0;
  int unsigned     out_delay_max = 10;
  int unsigned     out_errors_sent = 0;
  int unsigned     out_beats = 0;
  longint unsigned out_due           [$];
  bit              out_err           [$];
  longint unsigned out_last_due = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_scan_out_ready <= 1'b0;
      mem_scan_out_done_valid <= 1'b0;
      mem_scan_out_done_error <= 1'b0;
      out_due.delete();
      out_err.delete();
    end else begin
      if (scan_mem_out_valid && mem_scan_out_ready) begin
        longint unsigned due;
        automatic logic [AxiStrbWidth-1:0] strb = scan_mem_out.strb;
        out_beats++;
        if (scan_mem_out.addr[4:0] != '0) fail("scan beat not 32-byte aligned");
        if (strb != 32'h0000_ffff && strb != 32'hffff_0000 && strb != 32'hffff_ffff)
          fail($sformatf("scan beat strobe %h", strb));
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (strb[b]) begin
            automatic longint unsigned a = scan_mem_out.addr + b;
            if (host_bytes.exists(a)) fail($sformatf("scan output byte %h written twice", a));
            host_bytes[a] = scan_mem_out.data[8*b+:8];
          end
        end
        due = cycle + 1 + $urandom_range(out_delay_max);
        if (due <= out_last_due) due = out_last_due + 1;
        out_last_due = due;
        out_due.push_back(due);
        out_err.push_back($urandom_range(99) < out_error_percent);
      end
      mem_scan_out_ready <= $urandom_range(99) >= out_stall_percent;
      if (out_due.size() != 0 && out_due[0] <= cycle) begin
        void'(out_due.pop_front());
        mem_scan_out_done_valid <= 1'b1;
        mem_scan_out_done_error <= out_err[0];
        if (out_err[0]) out_errors_sent++;
        void'(out_err.pop_front());
      end else begin
        mem_scan_out_done_valid <= 1'b0;
        mem_scan_out_done_error <= 1'bx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Node writes and allocator
  // ---------------------------------------------------------------------------
  int unsigned     node_stall_percent = 0;
  longint unsigned node_due          [$];
  int unsigned     node_writes = 0;
  bit              written_ids       [int unsigned];
  bit              alloc_ids         [int unsigned];
  int unsigned     alloc_available = 1000000;
  int unsigned     op_reserved = 0;
  int unsigned     op_reserve_calls = 0;
  int unsigned     op_unreserved = 0;
  int unsigned     op_allocated = 0;
  // An update engine reserve in the cycle of the scan reserve, served first as in the allocator
  int unsigned     rival_reserve = 0;
  int unsigned     rival_taken = 0;
  int unsigned     next_alloc_id = AllocBase;

  int unsigned     fatal_pulses = 0;
  int unsigned     fault_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && scan_fe_tree_fault) fault_pulses++;
  end

  always @(posedge clk) begin
    if (rst_n && (scan_fe_fatal != '0)) begin
      if (!scan_fe_fatal.modify_read_error) fail("fatal cause other than a node read error");
      fatal_pulses++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_scan_node_ready <= 1'b0;
      mem_scan_node_idle <= 1'b1;
      mem_scan_alloc_ready <= 1'b0;
      mem_scan_alloc_id <= AllocBase;
      mem_scan_reserve_ok <= 1'b0;
      node_due.delete();
    end else begin
      if (scan_mem_node_valid && mem_scan_node_ready) begin
        automatic int unsigned id = scan_mem_node.id;
        node_writes++;
        if (!alloc_ids.exists(id)) fail($sformatf("node %0d written but not allocated", id));
        if (written_ids.exists(id)) fail($sformatf("node %0d written twice", id));
        written_ids[id] = 1;
        node_mem[id] = scan_mem_node.node;
        node_due.push_back(cycle + 1 + $urandom_range(20));
      end
      while (node_due.size() != 0 && node_due[0] <= cycle) void'(node_due.pop_front());
      mem_scan_node_idle <= node_due.size() == 0;
      mem_scan_node_ready <= $urandom_range(99) >= node_stall_percent;

      // Decided here, answered from a register in the next cycle
      mem_scan_reserve_ok <= 1'b0;
      if (scan_mem_reserve_valid) begin
        automatic int unsigned rival = (rival_reserve <= alloc_available) ? rival_reserve : 0;
        op_reserve_calls++;
        rival_taken += rival;
        if (scan_mem_reserve_count <= alloc_available - rival) begin
          alloc_available <= alloc_available - rival - scan_mem_reserve_count;
          op_reserved += scan_mem_reserve_count;
          mem_scan_reserve_ok <= 1'b1;
        end else begin
          alloc_available <= alloc_available - rival;
        end
        if (bad_arm_on_reserve) bad_armed = 1;
      end
      if (scan_mem_unreserve_valid) begin
        alloc_available <= alloc_available + scan_mem_unreserve_count;
        op_unreserved += scan_mem_unreserve_count;
      end
      if (scan_mem_alloc_valid && mem_scan_alloc_ready) begin
        if (op_allocated + op_unreserved >= op_reserved) fail("node allocated beyond the reservation");
        alloc_ids[mem_scan_alloc_id] = 1;
        op_allocated++;
        next_alloc_id++;
        mem_scan_alloc_id <= next_alloc_id;
      end
      mem_scan_alloc_ready <= $urandom_range(99) >= node_stall_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  function automatic int unsigned output_nodes(longint unsigned n, output int unsigned height);
    longint unsigned m = n;
    longint unsigned total = 0;
    height = 0;
    if (n == 0) return 0;
    forever begin
      longint unsigned k = (m + NodeEntries - 1) / NodeEntries;
      total += k;
      height++;
      if (k == 1) break;
      m = k;
    end
    return total;
  endfunction

  function automatic void set_result(int unsigned op, int unsigned a, int unsigned b,
                                     ref key_t keys[$], ref value_t vals[$]);
    key_t a_keys[$];
    key_t b_keys[$];
    tree_keys(a, a_keys);
    tree_keys(b, b_keys);
    keys.delete();
    vals.delete();
    if (op == OpUnion) begin
      value_t merged[key_t];
      key_t merged_keys[$];
      foreach (b_keys[i]) merged[b_keys[i]] = ref_map[b][b_keys[i]];
      foreach (a_keys[i]) merged[a_keys[i]] = ref_map[a][a_keys[i]];
      foreach (merged[k]) merged_keys.push_back(k);
      merged_keys.sort();
      foreach (merged_keys[i]) begin
        keys.push_back(merged_keys[i]);
        vals.push_back(merged[merged_keys[i]]);
      end
    end else begin
      foreach (a_keys[i]) begin
        key_t k = a_keys[i];
        bit in_b = ref_map[b].exists(k);
        if ((op == OpIntersect) == in_b) begin
          keys.push_back(k);
          vals.push_back(ref_map[a][k]);
        end
      end
    end
  endfunction

  // Nodes that a scan must read: the descent to the leaf of lo
  function automatic void scan_path(int unsigned tree, key_t lo, ref int unsigned ids[$]);
    int unsigned id = tree_root[tree];
    ids.delete();
    if (tree_height[tree] == 0) return;
    for (int level = tree_height[tree] - 1; level >= 0; level--) begin
      fx_node_t n = node_mem[id];
      int unsigned pick = 0;
      ids.push_back(id);
      if (level == 0) break;
      for (int i = 1; i < n.header.fill; i++) if (n.entries[i].key <= lo) pick = i;
      id = n.entries[pick].value[NodeIdWidth-1:0];
    end
  endfunction

  // Leaves in the order a stream reads them, from the leaf of lo
  function automatic void leaf_chain(int unsigned tree, key_t lo, ref int unsigned ids[$]);
    int unsigned path[$];
    int unsigned id;
    ids.delete();
    scan_path(tree, lo, path);
    if (path.size() == 0) return;
    id = path[$];
    while (id != NodeNone) begin
      ids.push_back(id);
      id = node_mem[id].header.right;
    end
  endfunction

  // Node checks of the interface specification, for the node reached at
  // level on the descent (first) or along the right links
  function automatic bit node_checks_pass(fx_node_t n, int unsigned tree, int unsigned level, bit first,
                                          bit key_mode, key_t lo, key_t prev_high);
    bit ok;
    ok = (n.header.tree == tree) && (n.header.level == level) && !n.header.flags.dead &&
        (n.header.fill >= 1) && (n.header.fill <= NodeEntries) &&
        (n.header.flags.low_inf || n.header.flags.high_inf ||
         (n.header.low_fence < n.header.high_fence));
    if (first && key_mode) begin
      ok &= (n.header.flags.low_inf || (n.header.low_fence <= lo)) &&
          (n.header.flags.high_inf || (lo < n.header.high_fence));
    end else if (first) begin
      ok &= n.header.flags.low_inf;
    end else begin
      ok &= !n.header.flags.low_inf && (n.header.low_fence == prev_high);
    end
    return ok;
  endfunction

  // Entries a stream can deliver from lo on (all of them for a set
  // operation), and how many come before the input becomes unavailable,
  // through a failed read or a failed node check (fault)
  function automatic void stream_model(int unsigned tree, key_t lo, bit key_mode, ref key_t keys[$],
                                       ref value_t vals[$], output bit failed, output int unsigned fail_at,
                                       output bit fault);
    int unsigned id = tree_root[tree];
    int unsigned level;
    bit first = 1;
    key_t prev_high = 0;
    int unsigned steps = 0;
    keys.delete();
    vals.delete();
    failed = 0;
    fail_at = 0;
    fault = 0;
    if (tree_height[tree] == 0) return;
    level = tree_height[tree] - 1;
    forever begin
      fx_node_t n;
      int unsigned good;
      if (bad_node.exists(id)) begin
        failed = 1;
        fail_at = keys.size();
        return;
      end
      if (!node_mem.exists(id)) $fatal(1, "model reached unknown node %0d", id);
      n = node_mem[id];
      if (!node_checks_pass(n, tree, level, first, key_mode, lo, prev_high)) begin
        failed = 1;
        fault = 1;
        fail_at = keys.size();
        return;
      end

      // Descent: the entry before the first key above lo
      if (level != 0) begin
        int unsigned pick = 0;
        for (int i = 1; i < n.header.fill; i++) begin
          if (key_mode && (n.entries[i].key <= lo)) pick = i;
          else break;
        end
        id = n.entries[pick].value[NodeIdWidth-1:0];
        level--;
        continue;
      end

      // Leaf entries up to the first one out of order or outside the fences
      good = n.header.fill;
      for (int e = 0; e < n.header.fill; e++) begin
        key_t k = n.entries[e].key;
        bit bad = !n.header.flags.high_inf && (k >= n.header.high_fence);
        if (e == 0) bad |= !n.header.flags.low_inf && (k < n.header.low_fence);
        else bad |= k <= n.entries[e-1].key;
        if (bad) begin
          good = e;
          break;
        end
      end
      for (int e = 0; e < good; e++) begin
        if (!key_mode || (n.entries[e].key >= lo)) begin
          keys.push_back(n.entries[e].key);
          vals.push_back(n.entries[e].value);
        end
      end
      if (good < n.header.fill || (!n.header.flags.high_inf && (n.header.right == NodeNone))) begin
        failed = 1;
        fault = 1;
        fail_at = keys.size();
        return;
      end
      if (n.header.flags.high_inf) return;
      prev_high = n.header.high_fence;
      first = 0;
      id = n.header.right;
      if (++steps > 100000) $fatal(1, "model walk of tree %0d does not end", tree);
    end
  endfunction

  // The merge of the specification on key lists: 1 if some step needs an
  // entry at or past a failure, with the entries produced before that step
  function automatic bit merge_model(int unsigned op, int unsigned a, int unsigned b, key_t lo, key_t hi,
                                     longint unsigned max_count, output int unsigned produced,
                                     output bit fault, ref key_t out_keys[$], ref value_t out_vals[$]);
    key_t ka[$];
    key_t kb[$];
    value_t va[$];
    value_t vb[$];
    bit fa;
    bit fb;
    bit fault_a;
    bit fault_b;
    int unsigned at_a;
    int unsigned at_b;
    int unsigned i = 0;
    int unsigned j = 0;
    produced = 0;
    fault = 0;
    out_keys.delete();
    out_vals.delete();
    stream_model(a, lo, op == OpScan, ka, va, fa, at_a, fault_a);
    if (op != OpScan) stream_model(b, 0, 0, kb, vb, fb, at_b, fault_b);
    else fb = 0;
    forever begin
      bit a_fail = fa && (i >= at_a);
      bit b_fail = fb && (j >= at_b);
      bit a_end = !a_fail && (i == ka.size());
      bit b_end = !b_fail && (j == kb.size());
      // A failing step looks at both inputs of a set operation
      fault = (a_fail && fault_a) || (b_fail && fault_b);
      case (op)
        OpScan: begin
          if (produced == max_count || a_end) return 0;
          if (a_fail) return 1;
          if (ka[i] > hi) return 0;
          out_keys.push_back(ka[i]);
          out_vals.push_back(va[i]);
          produced++;
          i++;
        end
        OpUnion: begin
          if (a_end && b_end) return 0;
          if (a_fail || b_fail) return 1;
          if (!a_end && (b_end || ka[i] <= kb[j])) begin
            out_keys.push_back(ka[i]);
            out_vals.push_back(va[i]);
            if (!b_end && ka[i] == kb[j]) j++;
            i++;
          end else begin
            out_keys.push_back(kb[j]);
            out_vals.push_back(vb[j]);
            j++;
          end
          produced++;
        end
        OpIntersect: begin
          if (a_end || b_end) return 0;
          if (a_fail || b_fail) return 1;
          if (ka[i] == kb[j]) begin
            out_keys.push_back(ka[i]);
            out_vals.push_back(va[i]);
            produced++;
            i++;
            j++;
          end else if (ka[i] < kb[j]) begin
            i++;
          end else begin
            j++;
          end
        end
        default: begin
          if (a_end) return 0;
          if (a_fail || b_fail) return 1;
          if (b_end || ka[i] < kb[j]) begin
            out_keys.push_back(ka[i]);
            out_vals.push_back(va[i]);
            produced++;
            i++;
          end else begin
            if (ka[i] == kb[j]) i++;
            j++;
          end
        end
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output tree walk
  // ---------------------------------------------------------------------------
  int unsigned output_heights[4];

  function automatic void check_output(int unsigned tree, ref key_t keys[$], ref value_t vals[$]);
    int unsigned height = tree_height[tree];
    int unsigned expect_height;
    int unsigned expect_nodes = output_nodes(keys.size(), expect_height);
    int unsigned seen[int unsigned];
    int unsigned level_ids[$];
    int unsigned next_ids[$];
    int unsigned leaf_pos = 0;
    int unsigned nodes = 0;

    if (height != expect_height) fail($sformatf("output height %0d, expected %0d", height, expect_height));
    if (height == 0) return;
    if (height < 4) output_heights[height]++;
    level_ids.push_back(tree_root[tree]);
    for (int level = height - 1; level >= 0; level--) begin
      next_ids.delete();
      foreach (level_ids[i]) begin
        int unsigned id = level_ids[i];
        fx_node_t n;
        longint unsigned sum = 0;
        bit root = (level == height - 1);
        bit leftmost = (i == 0);
        bit rightmost = (i + 1 == level_ids.size());
        if (!node_mem.exists(id) || !written_ids.exists(id)) begin
          fail($sformatf("output node %0d was not written", id));
          return;
        end
        if (seen.exists(id)) begin
          fail($sformatf("output node %0d reached twice", id));
          return;
        end
        seen[id] = 1;
        nodes++;
        n = node_mem[id];
        if (n.header.tree != tree || n.header.level != level)
          fail($sformatf("node %0d tree %0d level %0d", id, n.header.tree, n.header.level));
        if (n.header.flags.dead || n.header.reserved != 0 || n.header.tree_pad != 0 ||
            n.header.flags_pad != 0 || n.header.level_pad != 0)
          fail($sformatf("node %0d has stray header bits", id));
        if (n.header.fill > NodeEntries || n.header.fill == 0) fail($sformatf("node %0d fill %0d", id, n.header.fill));
        if (!root && n.header.fill < MinFill) fail($sformatf("node %0d underfull at %0d", id, n.header.fill));
        if (root && level > 0 && n.header.fill < 2) fail("internal root with one entry");
        if (i + 2 < level_ids.size() && n.header.fill != NodeEntries)
          fail($sformatf("node %0d of level %0d not full at %0d", id, level, n.header.fill));
        if (n.header.flags.low_inf != leftmost || n.header.flags.high_inf != rightmost)
          fail($sformatf("node %0d infinity flags wrong", id));
        if (leftmost && n.header.low_fence != 0) fail("leftmost low fence not zero");
        if (rightmost && n.header.high_fence != KeyMax) fail("rightmost high fence not all ones");
        if (n.header.right != (rightmost ? NodeNone : level_ids[i+1]))
          fail($sformatf("node %0d right link %0d", id, n.header.right));
        if (!rightmost && node_mem.exists(level_ids[i+1]) &&
            node_mem[level_ids[i+1]].header.low_fence != n.header.high_fence)
          fail($sformatf("node %0d high fence differs from the next low fence", id));
        for (int e = 0; e < n.header.fill; e++) begin
          key_t k = n.entries[e].key;
          if (e > 0 && k <= n.entries[e-1].key) fail($sformatf("node %0d keys out of order", id));
          if (!(n.header.flags.low_inf || k >= n.header.low_fence) ||
              !(n.header.flags.high_inf || k < n.header.high_fence))
            if (!(level > 0 && e == 0 && leftmost))
              fail($sformatf("node %0d key %h outside its fences", id, k));
          if (level == 0) begin
            if (leaf_pos >= keys.size()) begin
              fail("output has more keys than the reference");
            end else if (k != keys[leaf_pos] || n.entries[e].value != vals[leaf_pos]) begin
              fail($sformatf("output key %0d is %h/%h, expected %h/%h", leaf_pos, k,
                             n.entries[e].value, keys[leaf_pos], vals[leaf_pos]));
            end
            leaf_pos++;
            sum++;
          end else begin
            int unsigned child = n.entries[e].value[NodeIdWidth-1:0];
            int unsigned child_count = n.entries[e].value[ValueWidth-1:NodeIdWidth];
            next_ids.push_back(child);
            sum += child_count;
            if (node_mem.exists(child)) begin
              fx_node_t c = node_mem[child];
              if (c.header.count != child_count) fail($sformatf("child count of node %0d entry %0d", id, e));
              if (c.header.low_fence != k) fail($sformatf("node %0d entry %0d key is not the child low fence", id, e));
              if (e + 1 < n.header.fill && c.header.high_fence != n.entries[e+1].key)
                fail($sformatf("child %0d high fence", child));
              if (e + 1 == n.header.fill && c.header.high_fence != n.header.high_fence)
                fail($sformatf("last child %0d high fence", child));
            end
          end
        end
        if (level == 0 && !leftmost && n.header.low_fence != n.entries[0].key)
          fail($sformatf("leaf %0d low fence is not its first key", id));
        if (n.header.count != sum) fail($sformatf("node %0d count %0d, expected %0d", id, n.header.count, sum));
      end
      if (level > 0) level_ids = next_ids;
    end
    if (leaf_pos != keys.size()) fail($sformatf("output has %0d keys, expected %0d", leaf_pos, keys.size()));
    if (nodes != expect_nodes) fail($sformatf("output has %0d nodes, expected %0d", nodes, expect_nodes));
    if (nodes != op_allocated) fail($sformatf("%0d nodes allocated for %0d in the tree", op_allocated, nodes));
    foreach (alloc_ids[id]) if (!seen.exists(id)) fail($sformatf("allocated node %0d not in the tree", id));
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatcher side
  // ---------------------------------------------------------------------------
  int unsigned result_stall_percent = 20;
  int unsigned results_seen = 0;
  int unsigned starts_seen = 0;
  int unsigned ops_by_status[16];
  int unsigned ops_by_opcode[16];

  always @(posedge clk) begin
    if (disp_scan_start_valid && scan_disp_start_ready) starts_seen++;
    if (scan_disp_result_valid && disp_scan_result_ready) results_seen++;
  end

  task automatic clock(int unsigned n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic issue(input fx_start_t s, output fx_result_t r);
    longint unsigned begin_cycle = cycle;
    disp_scan_start <= s;
    disp_scan_start_valid <= 1'b1;
    do @(posedge clk); while (!scan_disp_start_ready);
    disp_scan_start_valid <= 1'b0;
    disp_scan_start <= 'x;
    forever begin
      disp_scan_result_ready <= $urandom_range(99) >= result_stall_percent;
      @(posedge clk);
      if (scan_disp_result_valid && disp_scan_result_ready) break;
      if (cycle - begin_cycle > OpCycleLimit) $fatal(1, "operation did not finish in %0d cycles", OpCycleLimit);
    end
    r = scan_disp_result;
    disp_scan_result_ready <= 1'b0;
    // Let the last responses of the models and the fatal monitor settle
    while (out_due.size() != 0 || node_due.size() != 0) @(posedge clk);
    clock(1 + $urandom_range(3));
    if (r.ctx != s.ctx) fail($sformatf("result ctx %0d for start ctx %0d", r.ctx, s.ctx));
    if (r.replaced) fail("replaced set");
    completed++;
    ops_by_status[r.status]++;
    ops_by_opcode[s.opcode[3:0]]++;
  endtask

  function automatic void reset_op_counters();
    op_reserved = 0;
    op_reserve_calls = 0;
    op_unreserved = 0;
    op_allocated = 0;
    written_ids.delete();
    alloc_ids.delete();
    out_errors_sent = 0;
    fatal_pulses = 0;
    fault_pulses = 0;
    out_beats = 0;
    host_bytes.delete();
    bad_hits = 0;
  endfunction

  function automatic fx_start_t new_start(int unsigned opcode);
    fx_start_t s = '0;
    s.ctx = $urandom;
    s.opcode = opcode;
    s.value = {$urandom, $urandom};
    s.tree_a = $urandom;
    s.tree_b = $urandom;
    s.tree_out = $urandom;
    s.key = {$urandom, $urandom};
    s.upper_key = {$urandom, $urandom};
    s.out_addr = {$urandom, $urandom, 4'h0};
    s.max_count = $urandom;
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // SCAN
  // ---------------------------------------------------------------------------
  // Outcomes of operations on trees that break the rules, per kind of damage
  localparam int unsigned DamageKinds = 9;
  bit          model_expect = 0;
  bit          preset_bad   [int unsigned];
  int unsigned damage_kind = 0;
  int unsigned damage_faults[DamageKinds];
  int unsigned damage_clean[DamageKinds];
  int unsigned damage_read_errors = 0;

  function automatic void check_outcome(bit must_fail, bit fault);
    if (must_fail && fault) damage_faults[damage_kind]++;
    else if (must_fail) damage_read_errors++;
    else damage_clean[damage_kind]++;
  endfunction

  int unsigned scan_errors_expected = 0;
  int unsigned scan_errors_ignored = 0;

  // bad_mode: 0 none, 1 a node of the descent, 2 any node, 3 the leaf after
  // the one that holds hi, which the stream reads ahead
  task automatic run_scan(int unsigned tree, key_t lo, key_t hi, int unsigned max_count,
                          int unsigned bad_mode = 0);
    fx_start_t s = new_start(OpScan);
    fx_result_t r;
    key_t expect_keys[$];
    value_t expect_vals[$];
    int unsigned path[$];
    bit must_fail = 0;
    bit expect_fault = 0;
    int unsigned produced;
    int unsigned updates_before = tree_updates;
    key_t model_keys[$];
    value_t model_vals[$];

    s.tree_a = tree;
    s.key = lo;
    s.upper_key = hi;
    s.max_count = max_count;
    s.out_addr = {$urandom_range(16'hffff), $urandom, 4'h0};
    if (s.out_addr[47:12] == '1) s.out_addr[47:40] = 8'h10;

    if (lo <= hi) begin
      key_t all_keys[$];
      tree_keys(tree, all_keys);
      foreach (all_keys[i]) begin
        key_t k = all_keys[i];
        if (k >= lo && k <= hi && expect_keys.size() < max_count) begin
          expect_keys.push_back(k);
          expect_vals.push_back(ref_map[tree][k]);
        end
      end
    end

    reset_op_counters();
    bad_node.delete();
    bad_armed = 0;
    bad_arm_on_reserve = 0;
    if (bad_mode != 0 && tree_height[tree] != 0 && lo <= hi && max_count != 0) begin
      scan_path(tree, lo, path);
      if (bad_mode == 1) begin
        bad_node[path[$urandom_range(path.size() - 1)]] = 1;
      end else if (bad_mode == 3) begin
        int unsigned chain[$];
        int unsigned next_path[$];
        int unsigned pick = 0;
        leaf_chain(tree, lo, chain);
        scan_path(tree, hi, next_path);
        foreach (chain[c]) if (chain[c] == next_path[$]) pick = c + 1;
        if (pick >= chain.size()) pick = chain.size() - 1;
        bad_node[chain[pick]] = 1;
      end else begin
        int unsigned pick = $urandom_range(node_mem.num() - 1);
        foreach (node_mem[id]) begin
          if (pick == 0) begin
            bad_node[id] = 1;
            break;
          end
          pick--;
        end
      end
      must_fail = merge_model(OpScan, tree, 0, lo, hi, max_count, produced, expect_fault, model_keys,
                              model_vals);
      bad_armed = 1;
    end

    // On a tree that breaks the rules the model's walk gives the pairs
    if (model_expect && bad_mode == 0) begin
      expect_keys.delete();
      expect_vals.delete();
      if (lo <= hi) begin
        must_fail = merge_model(OpScan, tree, 0, lo, hi, max_count, produced, expect_fault, model_keys,
                                model_vals);
        expect_keys = model_keys;
        expect_vals = model_vals;
      end
    end
    expect_fault = must_fail && expect_fault;

    issue(s, r);
    bad_armed = 0;
    if (bad_mode != 0 && must_fail) scan_errors_expected++;
    if (bad_mode != 0 && !must_fail && bad_hits != 0) scan_errors_ignored++;

    if (out_errors_sent != 0) must_fail = 1;
    if (fatal_pulses != 0) fail("scan raised a fatal cause");
    if (fault_pulses != expect_fault)
      fail($sformatf("scan raised %0d tree faults, expected %0d", fault_pulses, expect_fault));
    if (model_expect) check_outcome(must_fail, expect_fault);
    if (must_fail) begin
      if (r.status != StatusMemError || r.key != 0 || r.value != 0)
        fail($sformatf("scan expected MEM_ERROR, got status %0d key %h value %0d", r.status, r.key, r.value));
      return;
    end
    if (r.status != StatusOk || r.changed) fail($sformatf("scan status %0d changed %0d", r.status, r.changed));
    if (r.value != expect_keys.size()) fail($sformatf("scan count %0d, expected %0d", r.value, expect_keys.size()));
    if (r.key != (expect_keys.size() == 0 ? 0 : expect_keys[$]))
      fail($sformatf("scan last key %h", r.key));
    if (host_bytes.num() != PairBytesTb * expect_keys.size())
      fail($sformatf("scan wrote %0d bytes for %0d pairs", host_bytes.num(), expect_keys.size()));
    foreach (expect_keys[j]) begin
      logic [127:0] pair = {expect_vals[j], expect_keys[j]};
      for (int b = 0; b < PairBytesTb; b++) begin
        longint unsigned a = s.out_addr + PairBytesTb * j + b;
        if (!host_bytes.exists(a) || host_bytes[a] !== pair[8*b+:8]) begin
          fail($sformatf("scan pair %0d byte %0d wrong at %h", j, b, a));
          break;
        end
      end
    end
    if (tree_updates != updates_before || written_ids.num() != 0 || op_reserve_calls != 0)
      fail("scan touched the output side of set operations");
  endtask

  // ---------------------------------------------------------------------------
  // UNION, INTERSECT, DIFFERENCE
  // ---------------------------------------------------------------------------
  int unsigned kept_ops = 0;
  int unsigned clean_aborts = 0;
  int unsigned set_errors_ignored = 0;

  // After a read error: the reservation is balanced, and nodes taken in the
  // building pass stay allocated with one fatal pulse
  function automatic void check_kept(int unsigned out, int unsigned available,
                                     int unsigned expect_nodes, int unsigned expect_height);
    if (op_reserved != op_allocated + op_unreserved)
      fail($sformatf("reserved %0d, allocated %0d, returned %0d", op_reserved, op_allocated, op_unreserved));
    if (alloc_available != available - op_allocated)
      fail($sformatf("available %0d after the error, expected %0d less %0d kept", alloc_available,
                     available, op_allocated));
    if (op_allocated > expect_nodes) fail($sformatf("%0d nodes kept of %0d", op_allocated, expect_nodes));
    if (fatal_pulses != (op_allocated != 0))
      fail($sformatf("%0d fatal pulses with %0d nodes kept", fatal_pulses, op_allocated));
    foreach (written_ids[id]) begin
      if (node_mem[id].header.tree != out || node_mem[id].header.level >= expect_height)
        fail($sformatf("kept node %0d has tree %0d level %0d", id, node_mem[id].header.tree,
                       node_mem[id].header.level));
    end
  endfunction

  // bad_mode: 0 none, 1 leftmost path of A in pass one, 2 the same armed at the
  // reservation, 3 a node of A or B, 4 leaf bad_leaf of A (the root of A when
  // negative) armed at the reservation, 5 leaf bad_leaf of B in pass one, 6
  // the leaf of B after the one that holds the last key of A, in pass one, 7
  // the nodes of preset_bad in pass one
  task automatic run_set(int unsigned opcode, int unsigned a, int unsigned b, int unsigned out,
                         int unsigned available = 1000000, int unsigned bad_mode = 0,
                         int bad_leaf = -1);
    fx_start_t s = new_start(opcode);
    fx_result_t r;
    key_t keys[$];
    value_t vals[$];
    int unsigned expect_height;
    int unsigned expect_nodes;
    int unsigned path[$];
    fx_status_e expect_status;
    logic [NodeIdWidth-1:0] out_root = tree_root[out];
    logic [HeightWidth-1:0] out_height = tree_height[out];
    int unsigned updates_before = tree_updates;
    bit must_fail = 0;
    bit expect_fault = 0;
    bit late = 0;
    int unsigned produced = 0;
    key_t model_keys[$];
    value_t model_vals[$];

    s.tree_a = a;
    s.tree_b = b;
    s.tree_out = out;
    set_result(opcode, a, b, keys, vals);

    // On a tree that breaks the rules the model's merge gives the result,
    // and a failure shows in the counting pass
    if (model_expect && (bad_mode == 0 || bad_mode == 7)) begin
      bit fails;
      bad_node = preset_bad;
      fails = merge_model(opcode, a, b, 0, KeyMax, 0, produced, expect_fault, model_keys, model_vals);
      keys = model_keys;
      vals = model_vals;
      if (out != a && out != b && tree_height[out] == 0) begin
        must_fail = fails;
        expect_fault = fails && expect_fault;
      end
    end
    expect_nodes = output_nodes(keys.size(), expect_height);
    if (out == a || out == b) expect_status = StatusInvalid;
    else if (tree_height[out] != 0) expect_status = StatusOutputNotEmpty;
    else if (keys.size() == 0) expect_status = StatusOk;
    else if (expect_nodes + ((rival_reserve <= available) ? rival_reserve : 0) > available)
      expect_status = StatusNoSpace;
    else expect_status = StatusOk;

    reset_op_counters();
    alloc_available = available;
    bad_node.delete();
    bad_armed = 0;
    bad_arm_on_reserve = 0;
    if (bad_mode == 7) begin
      bad_node = preset_bad;
      bad_armed = 1;
    end else if (bad_mode != 0 && expect_status == StatusOk && tree_height[a] != 0) begin
      if (bad_mode == 4) begin
        int unsigned chain[$];
        leaf_chain(a, 0, chain);
        if (bad_leaf < 0) bad_node[tree_root[a]] = 1;
        else bad_node[chain[(bad_leaf < chain.size()) ? bad_leaf : chain.size() - 1]] = 1;
        late = 1;
      end else if (bad_mode >= 5 && tree_height[b] != 0) begin
        int unsigned chain[$];
        int unsigned pick = (bad_leaf < 0) ? 0 : bad_leaf;
        leaf_chain(b, 0, chain);
        if (bad_mode == 6) begin
          key_t a_keys[$];
          int unsigned last_path[$];
          tree_keys(a, a_keys);
          scan_path(b, a_keys[$], last_path);
          foreach (chain[c]) if (chain[c] == last_path[$]) pick = c + 1;
        end
        bad_node[chain[(pick < chain.size()) ? pick : chain.size() - 1]] = 1;
      end else if (bad_mode == 3) begin
        int unsigned pick;
        int unsigned source = $urandom_range(1) ? a : b;
        if (tree_height[source] == 0) source = a;
        scan_path(source, {$urandom, $urandom}, path);
        bad_node[path[$urandom_range(path.size() - 1)]] = 1;
      end else begin
        scan_path(a, 0, path);
        bad_node[path[$urandom_range(path.size() - 1)]] = 1;
        late = bad_mode == 2;
      end

      // Errors armed at the reservation hit the building pass only, which
      // does not run for an empty result
      if (late && keys.size() == 0) begin
        must_fail = 0;
      end else begin
        must_fail = merge_model(opcode, a, b, 0, KeyMax, 0, produced, expect_fault, model_keys, model_vals);
        expect_fault = must_fail && expect_fault;
      end
      if (late) bad_arm_on_reserve = 1;
      else bad_armed = 1;
    end

    rival_taken = 0;
    issue(s, r);
    alloc_available += rival_taken;
    bad_armed = 0;
    bad_arm_on_reserve = 0;
    if (!must_fail && bad_hits != 0) set_errors_ignored++;
    if (fault_pulses != expect_fault)
      fail($sformatf("set op raised %0d tree faults, expected %0d", fault_pulses, expect_fault));
    if (model_expect) check_outcome(must_fail, expect_fault);

    if (must_fail) begin
      if (r.status != StatusMemError || r.key != 0 || r.value != 0 || r.changed)
        fail($sformatf("set op expected MEM_ERROR, got status %0d value %0d", r.status, r.value));
      if (tree_updates != updates_before) fail("set op published after a read error");
      check_kept(out, available, expect_nodes, expect_height);
      if (late && op_allocated != 0) kept_ops++;
      else if (late) clean_aborts++;
      if ((op_allocated != 0) != (late && produced != 0))
        fail($sformatf("%0d nodes kept, %0d entries produced before the error in pass %0d", op_allocated,
                       produced, late ? 2 : 1));
      tree_root[out] = out_root;
      tree_height[out] = out_height;
      return;
    end

    if (fatal_pulses != 0) fail("set op raised a fatal cause without a read error");
    if (r.status != expect_status)
      fail($sformatf("op %0d on %0d,%0d into %0d: status %0d, expected %0d", opcode, a, b, out,
                     r.status, expect_status));
    if (r.key != 0) fail("set op result key not zero");
    if (expect_status != StatusOk || keys.size() == 0) begin
      if (r.value != 0 || r.changed) fail("set op without output reports a change");
      if (tree_updates != updates_before || written_ids.num() != 0 || op_allocated != 0 ||
          op_reserved != op_unreserved)
        fail("set op without output touched the output");
      if (tree_root[out] != out_root || tree_height[out] != out_height) fail("output tree changed");
      if (expect_status == StatusNoSpace && op_reserve_calls != 1) fail("NO_SPACE without a reservation attempt");
      return;
    end
    if (r.value != keys.size() || !r.changed)
      fail($sformatf("set op value %0d changed %0d, expected %0d", r.value, r.changed, keys.size()));
    if (tree_updates != updates_before + 1) fail("set op did not publish exactly once");
    if (op_reserved != expect_nodes || op_unreserved != 0)
      fail($sformatf("reserved %0d returned %0d for %0d nodes", op_reserved, op_unreserved, expect_nodes));
    check_output(out, keys, vals);
    ref_map[out].delete();
    foreach (keys[i]) ref_map[out][keys[i]] = vals[i];
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  function automatic void set_traffic(int unsigned level);
    case (level)
      0: begin
        park_percent = 0; retry_percent = 0; stall_percent = 0; wake_noise_percent = 0;
        out_stall_percent = 0; node_stall_percent = 0; result_stall_percent = 0;
      end
      1: begin
        park_percent = 10; retry_percent = 10; stall_percent = 20; wake_noise_percent = 10;
        out_stall_percent = 30; node_stall_percent = 30; result_stall_percent = 30;
      end
      default: begin
        park_percent = 30; retry_percent = 20; stall_percent = 50; wake_noise_percent = 30;
        out_stall_percent = 60; node_stall_percent = 60; result_stall_percent = 60;
      end
    endcase
  endfunction

  function automatic key_t some_key(int unsigned tree);
    int unsigned pick;
    if (ref_map[tree].num() == 0) return {$urandom, $urandom};
    begin
      key_t all_keys[$];
      tree_keys(tree, all_keys);
      pick = $urandom_range(all_keys.size() - 1);
      return all_keys[pick];
    end
  endfunction

  task automatic random_scan(int unsigned tree);
    key_t lo;
    key_t hi;
    int unsigned max_count;
    case ($urandom_range(5))
      0: begin lo = 0; hi = KeyMax; end
      1: begin lo = some_key(tree); hi = some_key(tree); end
      2: begin lo = some_key(tree) + $urandom_range(1); hi = lo + {$urandom, $urandom} % 64'h0000_1000_0000_0000; end
      3: begin lo = {$urandom, $urandom}; hi = {$urandom, $urandom}; end
      4: begin lo = some_key(tree); hi = KeyMax; end
      default: begin lo = 0; hi = some_key(tree); end
    endcase
    case ($urandom_range(3))
      0: max_count = 1 + $urandom_range(5);
      1: max_count = 1 + $urandom_range(100);
      default: max_count = 32'hffff_ffff;
    endcase
    run_scan(tree, lo, hi, max_count);
  endtask

  // ---------------------------------------------------------------------------
  // Trees that break the rules
  // ---------------------------------------------------------------------------
  // Every node of a tree, level by level from the root
  function automatic void tree_nodes(int unsigned tree, ref int unsigned ids[$]);
    int unsigned path[$];
    ids.delete();
    scan_path(tree, 0, path);
    foreach (path[i]) begin
      int unsigned id = path[i];
      while (id != NodeNone) begin
        ids.push_back(id);
        id = node_mem[id].header.right;
      end
    end
  endfunction

  function automatic int unsigned pick_id(ref int unsigned ids[$]);
    return ids[$urandom_range(ids.size() - 1)];
  endfunction

  // Damage of one kind to one node of the tree: 0 a right link back to this
  // or an earlier leaf, 1 another tree's id or leaf, 2 a wrong level, 3 the
  // dead flag, 4 a broken fence chain, 5 keys out of order or outside the
  // fences, 6 fill 0, 7 fill above 30, 8 a missing right link or a low fence
  // not below the high fence
  function automatic void damage(int unsigned kind, int unsigned other, ref int unsigned nodes[$],
                                 ref int unsigned leaves[$], ref int unsigned other_leaves[$],
                                 ref fx_node_t saved[int unsigned]);
    int unsigned k;
    int unsigned id;
    fx_node_t n;

    k = $urandom_range(leaves.size() - 1);
    if ($urandom_range(3) == 0) k = leaves.size() - 1;
    id = (kind inside {0, 4, 5, 8} || $urandom_range(2) != 0) ? leaves[k] : pick_id(nodes);
    if (!saved.exists(id)) saved[id] = node_mem[id];
    n = node_mem[id];
    case (kind)
      0: begin
        n.header.right = leaves[$urandom_range(k)];
        if (n.header.flags.high_inf && $urandom_range(1)) n.header.flags.high_inf = 1'b0;
      end
      1: begin
        if ($urandom_range(1)) begin
          n.header.tree = other;
        end else begin
          n = node_mem[leaves[k]];
          id = leaves[k];
          if (!saved.exists(id)) saved[id] = n;
          n.header.right = other_leaves[$urandom_range(other_leaves.size() - 1)];
          n.header.flags.high_inf = 1'b0;
        end
      end
      2: n.header.level = n.header.level ^ LevelWidth'(1 + $urandom_range(6));
      3: n.header.flags.dead = 1'b1;
      4: begin
        case ($urandom_range(3))
          0: n.header.low_fence = n.header.low_fence + 1;
          1: n.header.low_fence = n.header.low_fence - 1;
          2: n.header.flags.low_inf = !n.header.flags.low_inf;
          default: begin
            n.header.high_fence = n.header.high_fence + 1 + $urandom_range(3);
            n.header.flags.high_inf = 1'b0;
          end
        endcase
      end
      5: begin
        int unsigned e = $urandom_range(n.header.fill - 1);
        case ($urandom_range(3))
          0: begin
            if (e + 1 < n.header.fill) begin
              fx_entry_t t = n.entries[e];
              n.entries[e] = n.entries[e+1];
              n.entries[e+1] = t;
            end else if (e > 0) begin
              n.entries[e].key = n.entries[e-1].key;
            end else begin
              n.entries[0].key = n.header.low_fence - 1;
              n.header.flags.low_inf = 1'b0;
              n.header.low_fence = n.header.low_fence | 1;
              n.entries[0].key = n.header.low_fence - 1;
            end
          end
          1: if (e > 0) n.entries[e].key = n.entries[e-1].key;
             else n.entries[0].key = n.entries[n.header.fill-1].key + 1;
          2: begin
            n.header.flags.high_inf = 1'b0;
            n.header.high_fence = n.entries[e].key;
          end
          default: n.entries[e].key = n.entries[e].key ^ (64'h1 << $urandom_range(63));
        endcase
      end
      6: n.header.fill = 0;
      7: n.header.fill = NodeEntries + 1 + $urandom_range(255 - NodeEntries - 1);
      default: begin
        if ($urandom_range(1)) begin
          n.header.right = NodeNone;
          n.header.flags.high_inf = 1'b0;
          if (n.header.high_fence == KeyMax) n.header.high_fence = KeyMax - 1;
        end else begin
          n.header.flags.high_inf = 1'b0;
          n.header.high_fence = n.header.low_fence - $urandom_range(1);
        end
      end
    endcase
    node_mem[id] = n;
  endfunction

  task automatic damaged_tree_ops(int unsigned kind, int unsigned tree, int unsigned other);
    fx_node_t saved[int unsigned];
    int unsigned nodes[$];
    int unsigned leaves[$];
    int unsigned other_leaves[$];
    key_t lo;

    // Node lists come from the intact trees, because a damaged chain can loop
    tree_nodes(tree, nodes);
    leaf_chain(tree, 0, leaves);
    leaf_chain(other, 0, other_leaves);
    damage_kind = kind;
    damage(kind, other, nodes, leaves, other_leaves, saved);
    if ($urandom_range(1)) damage(kind, other, nodes, leaves, other_leaves, saved);
    model_expect = 1;
    run_scan(tree, 0, KeyMax, 32'hffff_ffff);
    lo = some_key(tree) + $urandom_range(1);
    run_scan(tree, lo, KeyMax, 1 + $urandom_range(60));
    run_scan(tree, 0, some_key(tree), 32'hffff_ffff);
    run_set(OpUnion, tree, other, fresh_output());
    run_set(OpIntersect, other, tree, fresh_output());
    run_set(OpDifference, tree, other, fresh_output());
    run_set(OpDifference, other, tree, fresh_output());
    if ($urandom_range(3) == 0) run_set(OpUnion, tree, tree, fresh_output());
    model_expect = 0;
    foreach (saved[id]) node_mem[id] = saved[id];
  endtask

  // A failed check on one input beside a read error on the other, both
  // early in the counting pass: whether the tree fault is set must not
  // depend on which of them shows first
  task automatic fault_beside_read_error(int unsigned tree, int unsigned other);
    int unsigned leaves[$];
    fx_node_t saved;
    leaf_chain(tree, 0, leaves);
    saved = node_mem[leaves[0]];
    node_mem[leaves[0]].header.flags.dead = 1'b1;
    preset_bad.delete();
    preset_bad[tree_root[other]] = 1;
    damage_kind = 3;
    model_expect = 1;
    run_set(OpUnion, tree, other, fresh_output(), 1000000, 7);
    run_set(OpIntersect, other, tree, fresh_output(), 1000000, 7);
    model_expect = 0;
    preset_bad.delete();
    node_mem[leaves[0]] = saved;
  endtask

  int unsigned out_next = FirstOutputTree;
  function automatic int unsigned fresh_output();
    int unsigned t = out_next;
    out_next = (out_next == NumTrees - 1) ? FirstOutputTree : out_next + 1;
    clear_tree(t);
    return t;
  endfunction

  initial begin
    int unsigned seed;
    automatic int unsigned random_ops = 150;
    int unsigned input_trees[$];
    automatic int build_error_points[$] = '{-1, 0, 1, 2, 7, 15, 1000};

    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 150;
    rst_n = 1'b0;
    disp_scan_start_valid = 1'b0;
    disp_scan_start = 'x;
    disp_scan_result_ready = 1'b0;
    foreach (tree_root[t]) begin
      tree_root[t] = NodeNone;
      tree_height[t] = 0;
    end
    set_traffic(0);

    // Input trees: 1 single leaf, 2 height two, 3 height three, 4 height four,
    // 5 to 8 related and disjoint trees for set operations
    make_tree(1, 1 + $urandom_range(29), 0, 0, 1);
    make_tree(2, 30 + $urandom_range(400), 0, 0, 2);
    make_tree(3, 450 + $urandom_range(600), 0, 0, 3);
    make_tree(4, 6750 + $urandom_range(500), 0, 0, 4);
    make_tree(5, 200 + $urandom_range(300), 64'h1000, 64'h4000);
    make_related(6, 5, 50, 150, 64'h1000, 64'h4000);
    make_tree(7, 300 + $urandom_range(300), 64'h8000_0000_0000_0000, 64'h0000_0000_0001_0000);
    make_tree(8, 5 + $urandom_range(20), 64'h2000, 64'h100);
    make_tree(9, 2, 0, 0, 1);
    ref_map[10].delete();
    ref_map[10][0] = 64'h1234;
    ref_map[10][KeyMax] = 64'h5678;
    ref_map[10][1] = 64'h9abc;
    build_tree(10, 1);
    make_tree(11, 900 + $urandom_range(400), 64'h3000, 64'h1_0000, 3);
    input_trees = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
    $display("trees: %0d nodes, heights %0d %0d %0d %0d", node_mem.num(), tree_height[1],
             tree_height[2], tree_height[3], tree_height[4]);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Scans: edges first
    run_scan(EmptyTree, 0, KeyMax, 100);
    run_scan(2, 5, 4, 100);
    run_scan(2, 0, KeyMax, 0);
    foreach (input_trees[i]) run_scan(input_trees[i], 0, KeyMax, 32'hffff_ffff);
    run_scan(10, 0, 0, 10);
    run_scan(10, KeyMax, KeyMax, 10);
    run_scan(10, 1, KeyMax - 1, 10);
    run_scan(3, some_key(3), some_key(3) + 1, 3);
    run_scan(4, 0, KeyMax, 7);
    run_scan(7, 0, 64'h7fff_ffff_ffff_ffff, 100);
    for (int i = 0; i < 20; i++) random_scan(input_trees[$urandom_range(input_trees.size() - 1)]);

    // Set operations on fixed pairs
    set_traffic(1);
    run_set(OpUnion, 5, 6, fresh_output());
    run_set(OpIntersect, 5, 6, fresh_output());
    run_set(OpDifference, 5, 6, fresh_output());
    run_set(OpDifference, 6, 5, fresh_output());
    run_set(OpUnion, 5, 5, fresh_output());
    run_set(OpIntersect, 3, 3, fresh_output());
    run_set(OpDifference, 2, 2, fresh_output());
    run_set(OpUnion, 5, 7, fresh_output());
    run_set(OpIntersect, 5, 7, fresh_output());
    run_set(OpDifference, 7, 5, fresh_output());
    run_set(OpUnion, 5, 8, fresh_output());
    run_set(OpIntersect, 5, 8, fresh_output());
    run_set(OpDifference, 8, 5, fresh_output());
    run_set(OpUnion, EmptyTree, EmptyTree, fresh_output());
    run_set(OpUnion, EmptyTree, 2, fresh_output());
    run_set(OpUnion, 2, EmptyTree, fresh_output());
    run_set(OpIntersect, EmptyTree, 2, fresh_output());
    run_set(OpDifference, 2, EmptyTree, fresh_output());
    run_set(OpDifference, EmptyTree, 2, fresh_output());
    run_set(OpUnion, 1, 9, fresh_output());
    run_set(OpUnion, 10, 9, fresh_output());
    run_set(OpUnion, 3, 11, fresh_output());
    run_set(OpUnion, 4, 2, fresh_output());

    // Rejections: output names an input, output not empty, no space
    begin
      automatic int unsigned t = fresh_output();
      run_set(OpUnion, 5, 6, t);
      run_set(OpUnion, 2, 3, t);
      run_set(OpIntersect, t, 6, t);
      run_set(OpDifference, 6, t, t);
      run_scan(t, 0, KeyMax, 32'hffff_ffff);
      run_set(OpIntersect, t, 6, fresh_output());
    end
    begin
      key_t keys[$];
      value_t vals[$];
      int unsigned h;
      int unsigned need;
      set_result(OpUnion, 5, 7, keys, vals);
      need = output_nodes(keys.size(), h);
      run_set(OpUnion, 5, 7, fresh_output(), need - 1);
      run_set(OpUnion, 5, 7, fresh_output(), 0);
      run_set(OpUnion, 5, 7, fresh_output(), need);
      set_result(OpUnion, 1, 9, keys, vals);
      need = output_nodes(keys.size(), h);
      run_set(OpUnion, 1, 9, fresh_output(), need - 1);

      // The update engine reserves in the same cycle, around the last free node
      set_result(OpUnion, 5, 7, keys, vals);
      need = output_nodes(keys.size(), h);
      rival_reserve = 1;
      run_set(OpUnion, 5, 7, fresh_output(), need);
      run_set(OpUnion, 5, 7, fresh_output(), need + 1);
      rival_reserve = 2;
      run_set(OpUnion, 5, 7, fresh_output(), need + 1);
      rival_reserve = need + 2;
      run_set(OpUnion, 5, 7, fresh_output(), need + 1);
      rival_reserve = 0;
    end

    // Output write errors and node read errors
    set_traffic(1);
    out_error_percent = 30;
    for (int i = 0; i < 6; i++) random_scan(input_trees[1 + $urandom_range(input_trees.size() - 2)]);
    out_error_percent = 0;
    for (int i = 0; i < 4; i++) run_scan(2 + $urandom_range(2), {$urandom, $urandom}, KeyMax, 500, 1);
    for (int i = 0; i < 4; i++) run_scan(2 + $urandom_range(2), 0, KeyMax, 32'hffff_ffff, 2);
    run_set(OpUnion, 5, 6, fresh_output(), 1000000, 1);
    run_set(OpIntersect, 3, 11, fresh_output(), 1000000, 2);
    run_set(OpUnion, 3, 11, fresh_output(), 1000000, 2);
    run_set(OpDifference, 5, 6, fresh_output(), 1000000, 3);
    run_set(OpUnion, 2, 3, fresh_output(), 1000000, 3);

    // Read errors on leaves read ahead: needed or not as the merge decides
    for (int i = 0; i < 6; i++) begin
      automatic int unsigned t = 2 + $urandom_range(2);
      automatic key_t lo = some_key(t);
      set_traffic(i % 3);
      run_scan(t, lo, lo + $urandom_range(64'h400), 1000, 3);
      run_scan(t, lo, some_key(t), 1 + $urandom_range(40), 3);
    end
    for (int i = 0; i < 6; i++) begin
      set_traffic(i % 3);
      run_set(OpIntersect, 8, 5, fresh_output(), 1000000, 5, i);
      run_set(OpDifference, 8, 5, fresh_output(), 1000000, 5, i);
      run_set(OpIntersect, 1, 3, fresh_output(), 1000000, 5, i);
      run_set(OpIntersect, 8, 5, fresh_output(), 1000000, 6);
      run_set(OpDifference, 8, 11, fresh_output(), 1000000, 6);
    end

    // Read errors at several points of the building pass
    foreach (build_error_points[i]) begin
      set_traffic(i % 3);
      run_set(OpUnion, 11, 8, fresh_output(), 1000000, 4, build_error_points[i]);
      run_set(OpUnion, 3, 5, fresh_output(), 1000000, 4, build_error_points[i]);
    end

    // Node checks on damaged input trees, each put back afterwards
    begin
      automatic int unsigned damaged[6] = '{1, 2, 3, 5, 8, 11};
      automatic int unsigned others[4] = '{2, 5, 6, 8};
      for (int round = 0; round < 3; round++) begin
        for (int unsigned kind = 0; kind < DamageKinds; kind++) begin
          automatic int unsigned t = damaged[$urandom_range(5)];
          automatic int unsigned o = others[$urandom_range(3)];
          if (o == t) o = (t == 5) ? 6 : 5;
          set_traffic((round + kind) % 3);
          damaged_tree_ops(kind, t, o);
        end
      end
      for (int i = 0; i < 8; i++) begin
        set_traffic(i % 3);
        fault_beside_read_error((i % 2) ? 3 : 11, (i % 4 < 2) ? 8 : 5);
      end
    end

    // Random mix
    for (int i = 0; i < random_ops; i++) begin
      automatic int unsigned kind = $urandom_range(99);
      set_traffic($urandom_range(2));
      out_error_percent = ($urandom_range(9) == 0) ? 20 : 0;
      if (kind < 45) begin
        random_scan($urandom_range(1) ? input_trees[$urandom_range(input_trees.size() - 1)] :
                    FirstOutputTree + $urandom_range(NumTrees - FirstOutputTree - 1));
      end else begin
        automatic int unsigned ops[3] = '{OpUnion, OpIntersect, OpDifference};
        automatic int unsigned a = input_trees[$urandom_range(input_trees.size() - 1)];
        automatic int unsigned b = input_trees[$urandom_range(input_trees.size() - 1)];
        int unsigned out;
        automatic int unsigned bad = 0;
        if ($urandom_range(3) == 0) a = FirstOutputTree + $urandom_range(NumTrees - FirstOutputTree - 1);
        if ($urandom_range(3) == 0) b = FirstOutputTree + $urandom_range(NumTrees - FirstOutputTree - 1);
        if (a == 4) a = 3;
        if (b == 4) b = 3;
        case ($urandom_range(19))
          0: out = a;
          1: out = b;
          2: out = FirstOutputTree + $urandom_range(NumTrees - FirstOutputTree - 1);
          default: out = fresh_output();
        endcase
        if ($urandom_range(9) == 0) bad = 1 + $urandom_range(2);
        run_set(ops[$urandom_range(2)], a, b, out, ($urandom_range(9) == 0) ? $urandom_range(40) : 1000000, bad);
      end
    end

    repeat (20) @(posedge clk);
    if (starts_seen != completed || results_seen != completed)
      fail($sformatf("%0d starts, %0d results, %0d operations", starts_seen, results_seen, completed));
    $display("operations %0d: scan %0d union %0d intersect %0d difference %0d", completed,
             ops_by_opcode[OpScan & 15], ops_by_opcode[OpUnion & 15], ops_by_opcode[OpIntersect & 15],
             ops_by_opcode[OpDifference & 15]);
    $display("status: ok %0d no_space %0d invalid %0d not_empty %0d mem_error %0d", ops_by_status[StatusOk],
             ops_by_status[StatusNoSpace], ops_by_status[StatusInvalid], ops_by_status[StatusOutputNotEmpty],
             ops_by_status[StatusMemError]);
    $display("output heights: one %0d two %0d three %0d", output_heights[1], output_heights[2],
             output_heights[3]);
    $display("read errors after the reservation: %0d kept nodes and halted, %0d returned everything",
             kept_ops, clean_aborts);
    $display("read errors on nodes not needed: scans %0d, set operations %0d (scans needing one %0d)",
             scan_errors_ignored, set_errors_ignored, scan_errors_expected);
    begin
      automatic bit every_kind = 1;
      automatic int unsigned clean = 0;
      for (int unsigned kind = 0; kind < DamageKinds; kind++) begin
        $display("damage kind %0d: %0d tree faults, %0d completed without needing the node", kind,
                 damage_faults[kind], damage_clean[kind]);
        if (damage_faults[kind] == 0) every_kind = 0;
        clean += damage_clean[kind];
      end
      if (!every_kind || clean == 0) fail("some kind of damage never led to a tree fault, or none was passed by");
    end
    if (errors == 0 && completed >= MinOps && ops_by_status[StatusNoSpace] != 0 &&
        output_heights[1] != 0 && output_heights[2] != 0 && output_heights[3] != 0 &&
        ops_by_status[StatusInvalid] != 0 && ops_by_status[StatusOutputNotEmpty] != 0 &&
        ops_by_status[StatusMemError] != 0 && kept_ops != 0 && clean_aborts != 0 &&
        scan_errors_ignored != 0 && set_errors_ignored != 0)
      $display("PASSED tb_fx_scanset");
    else
      $error("FAILED tb_fx_scanset: %0d errors, %0d operations", errors, completed);
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
