// Target tests: idle latency, throughput, read bandwidth, 70/30 latency and node port waits

class fx_perf_test extends fx_test;
  function new(fx_env env);
    super.new(env);
  endfunction

  // The monitor follows commands from an idle engine on
  task watch();
    if (!fx_perf_log::present) $fatal(1, "the performance monitor is not bound into fx_top");
    env.wait_idle();
    fx_perf_log::clear();
    fx_perf_log::active = 1;
    env.cycles(2);
  endtask

  // Smallest tree of a height that the cache can hold whole, on consecutive ids
  task build_compact(int unsigned tree, int unsigned height);
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.builder.dense_ids = 1;
    env.build(tree, height);
    env.builder.dense_ids = 0;
  endtask

  // One SEARCH of the first key of every leaf, so every node was read
  task warm(int unsigned tree, int unsigned ring);
    fx_tree_image img = env.builder.images[tree];
    for (int i = 0; i < img.levels[0].size(); i++) begin
      fx_cmd c = env.lookup(tree, OpSearch);
      c.desc.key = img.levels[0][i].keys[0];
      env.agents[ring].push(c);
    end
    env.drain();
  endtask

  function longint unsigned in_engine(fx_perf_rec r);
    return r.cpl_issued - r.decoded;
  endfunction
endclass

// Idle SEARCH that walks four resident levels from the root
class fx_test_latency extends fx_perf_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 550;
  endfunction

  // Time one SEARCH alone, checking its node reads unless reads is 0. The
  // latency is 0 when the sample is unusable.
  task sample(key_t key, int unsigned reads, output longint unsigned latency);
    fx_cmd c = env.lookup(39, OpSearch);
    longint unsigned node_reads = env.mem.node_reads;
    latency = 0;
    c.desc.key = key;
    env.mem.fetch_last_beat[0].delete();
    env.mem.cpl_aw_first[0].delete();
    fx_perf_log::done.delete();
    env.agents[0].push(c);
    env.drain();
    env.cycles(20);
    if (env.mem.fetch_last_beat[0].size() != 1 || env.mem.cpl_aw_first[0].size() != 1 ||
        fx_perf_log::done.size() != 1) begin
      fx_report::error($sformatf("latency sample of key 0x%016h: %0d fetches, %0d completion writes, %0d timelines",
                                 key, env.mem.fetch_last_beat[0].size(), env.mem.cpl_aw_first[0].size(),
                                 fx_perf_log::done.size()));
      return;
    end
    if (reads != 0 && (fx_perf_log::done[0].node_requests != reads || fx_perf_log::done[0].node_hits != reads))
      fx_report::error($sformatf("latency sample of key 0x%016h: %0d node requests and %0d hits, expected %0d",
                                 key, fx_perf_log::done[0].node_requests, fx_perf_log::done[0].node_hits, reads));
    if (env.mem.node_reads != node_reads)
      fx_report::error($sformatf("latency sample of key 0x%016h read %0d nodes from memory", key,
                                 env.mem.node_reads - node_reads));
    latency = env.mem.cpl_aw_first[0][0] - env.mem.fetch_last_beat[0][0];
  endtask

  task body();
    int unsigned samples = 50;
    longint unsigned worst = 0, sum = 0, hit_worst = 0, hit_sum = 0;
    fx_tree_image img;
    fx_node halves[2];
    build_compact(39, 4);
    env.hand_in_built();
    env.mem.read_jitter = 0;
    img = env.builder.images[39];
    $display("tree 39: height 4, %0d nodes", img.node_count);
    env.enable_rings(8'h01);
    watch();
    warm(39, 0);
    halves[0] = img.levels[3][0].children[0];
    halves[1] = img.levels[3][0].children[1];

    // Each key lies under the other child of the root than the key before, so
    // the cached path of the tree never holds it and the descent starts at the root
    for (int i = 0; i < samples; i++) begin
      fx_node node = halves[i % 2];
      longint unsigned latency;
      while (node.level > 0) node = node.children[$urandom_range(node.children.size() - 1)];
      sample(node.keys[$urandom_range(node.keys.size() - 1)], 4, latency);
      sum += latency;
      if (latency > worst) worst = latency;
    end

    // The same key twice, the second from the cached leaf
    for (int i = 0; i < samples; i++) begin
      key_t key = env.pick_key(39);
      longint unsigned latency;
      sample(key, 0, latency);
      sample(key, 1, latency);
      hit_sum += latency;
      if (latency > hit_worst) hit_worst = latency;
    end

    $display("LATENCY idle SEARCH, height 4 from the root, four resident nodes: worst %0d cycles, mean %0.1f over %0d (target 48)",
             worst, real'(sum) / samples, samples);
    $display("LATENCY_PATH_HIT idle SEARCH from the cached leaf, one node: worst %0d cycles, mean %0.1f over %0d (no target)",
             hit_worst, real'(hit_sum) / samples, samples);
    if (worst > 48) fx_report::error($sformatf("idle SEARCH latency %0d cycles misses the target of 48", worst));
  endtask
endclass

// Resident random SEARCH rate with 32 in flight
class fx_test_throughput extends fx_perf_test;
  bit [7:0] ring_mask;
  int unsigned height;

  function new(fx_env env, bit [7:0] ring_mask, int unsigned height = 3);
    super.new(env);
    this.ring_mask = ring_mask;
    this.height = height;
    min_commands = 4000;
  endfunction

  task body();
    int unsigned trees[$] = '{42};
    longint unsigned cycles_all[$];
    longint unsigned node_reads;
    int unsigned n_cmds = 4000;
    real per_cmd;
    int unsigned rings = $countones(ring_mask);
    if (height == 3) begin
      env.builder.fill = fx_tree_builder::FillRandom;
      env.builder.root_children_max = 6;
      env.build(42, 3);
    end else begin
      build_compact(42, height);
    end
    env.hand_in_built();
    env.mem.read_jitter = 0;
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 7;
      env.agents[r].cq_log = 7;
      env.agents[r].max_batch = 32;
      env.agents[r].release_batch = 16;
    end
    env.enable_rings(ring_mask);
    warm(42, 0);
    foreach (env.agents[r]) env.agents[r].cpl_cycles.delete();

    node_reads = env.mem.node_reads;
    traffic(n_cmds, ring_mask, trees, 0, OpSearch);
    env.drain();
    node_reads = env.mem.node_reads - node_reads;
    foreach (env.agents[r]) cycles_all = {cycles_all, env.agents[r].cpl_cycles};
    cycles_all.sort();
    begin
      int unsigned lo = cycles_all.size() / 10, hi = cycles_all.size() * 9 / 10;
      per_cmd = real'(cycles_all[hi] - cycles_all[lo]) / (hi - lo);
    end
    $display("THROUGHPUT resident SEARCH, height %0d, from %0d ring(s): %0.2f cycles per completion (target 6.00), %0d node reads in the run",
             height, rings, per_cmd, node_reads);
    if (height != 3 && node_reads != 0)
      fx_report::error($sformatf("the height-%0d tree was not resident: %0d node reads", height, node_reads));
    if (per_cmd > 6.0)
      fx_report::error($sformatf("%0.2f cycles per completion misses the target of 6", per_cmd));
  endtask
endclass

// Read bandwidth on a tree eight times the node cache, 60-cycle memory
class fx_test_bandwidth extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 3000;
  endfunction

  task body();
    int unsigned trees[$] = '{44};
    int unsigned n_cmds = 3000;
    real ratio;
    longint unsigned beats0, cycle0, done0;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.keys = fx_tree_builder::KeysSparse;
    env.builder.root_children_min = 19;
    env.builder.root_children_max = 19;
    env.builder.id_span = 1 << 14;
    env.build(44, 4);
    $display("tree 44: %0d nodes, %0d keys", env.builder.images[44].node_count, env.model.trees[44].size());
    if (env.builder.images[44].node_count < 4096) fx_report::error("bandwidth tree below 4096 nodes");
    env.hand_in_built();
    env.mem.read_latency = 60;
    env.mem.read_jitter = 0;
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 7;
      env.agents[r].cq_log = 7;
      env.agents[r].max_batch = 32;
    end
    env.enable_rings(8'hff);
    traffic(n_cmds, 8'hff, trees, 0, OpSearch);

    // Window from a tenth to nine tenths of the run
    while (env.completed() < n_cmds / 10) env.cycles(10);
    env.mem.start_window();
    done0 = env.completed();
    cycle0 = env.axi.cycle;
    while (env.completed() < n_cmds * 9 / 10) env.cycles(10);
    ratio = env.mem.window_ratio();
    $display("BANDWIDTH read beats per cycle %0.3f over %0d cycles and %0d commands (target 0.700), %0d node reads",
             ratio, env.axi.cycle - cycle0, env.completed() - done0, env.mem.node_reads);
    env.drain();
    if (ratio < 0.7) fx_report::error($sformatf("read bandwidth %0.1f%% misses the target of 70%%", 100.0 * ratio));
  endtask
endclass

// 70/30 SEARCH and INSERT with all 32 contexts busy, timed from decode to completion issue
class fx_test_latency_mix extends fx_perf_test;
  bit one_tree;
  int unsigned n_cmds = 4000;
  // Share of the window's cycles with every context in use that the run needs
  real full_load_min = 0.95;

  function new(fx_env env, bit one_tree = 0);
    super.new(env);
    this.one_tree = one_tree;
    min_commands = n_cmds;
  endfunction

  task body();
    int unsigned trees[$];
    int unsigned height_before[int unsigned];
    int unsigned insert_pct = 30;
    fx_cmd cmds[NumRings][$];
    fx_perf_rec measured[$];
    longint unsigned window_lo, window_hi, full = 0, worst = 0, worst_arrival = 0, sum = 0, sum_arrival = 0;
    longint unsigned over = 0, worst_search = 0, worst_insert = 0, trace_at;
    int unsigned root_splits = 0;
    real full_share;
    longint unsigned cold_worst = 0, cold_sum = 0;

    // Every root is full, so the first split below it splits the root
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 30;
    env.builder.root_children_max = 30;
    if (one_tree) begin
      trees = '{59};
      env.build(59, 2);
    end else begin
      trees = '{59, 60, 61, 62};
      env.build(59, 2);
      env.build(60, 2);
      env.builder.root_children_min = 2;
      env.builder.root_children_max = 4;
      env.build(61, 3);
      env.build(62, 3);
    end
    foreach (trees[i]) height_before[trees[i]] = env.builder.images[trees[i]].height;
    env.hand_in_built();
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 7;
      env.agents[r].cq_log = 7;
      env.agents[r].max_batch = 32;
      env.agents[r].release_batch = 16;
    end
    env.enable_rings(8'hff);
    void'($value$plusargs("INSERT_PCT=%d", insert_pct));

    // Cold start: one command per context on trees that nothing has read yet
    watch();
    repeat (NumContexts) begin
      int unsigned tree = trees[$urandom_range(trees.size() - 1)];
      fx_cmd c = env.lookup(tree, $urandom_range(99) < insert_pct ? OpInsert : OpSearch);
      if (c.desc.opcode == OpInsert) c.desc.key = {$urandom, $urandom};
      env.agents[$urandom_range(NumRings - 1)].push(c);
    end
    env.drain();
    foreach (fx_perf_log::done[i]) begin
      longint unsigned latency = in_engine(fx_perf_log::done[i]);
      cold_sum += latency;
      if (latency > cold_worst) cold_worst = latency;
    end
    if (fx_perf_log::done.size() != NumContexts)
      fx_report::error($sformatf("%0d cold-start timelines for %0d commands", fx_perf_log::done.size(), NumContexts));
    else
      $display("COLD_START %0d%% INSERT, %0s, first %0d commands on cold trees, decode to completion issue: worst %0d cycles, mean %0.1f (no target)",
               insert_pct, one_tree ? "one tree" : $sformatf("%0d trees", trees.size()), NumContexts, cold_worst,
               real'(cold_sum) / NumContexts);
    fx_perf_log::active = 0;

    // Every node of every tree is read once before the measured window
    foreach (trees[i]) warm(trees[i], i % NumRings);
    watch();
    for (int r = 0; r < NumRings; r++) begin
      env.mem.desc_arrival[r].delete();
      env.mem.cpl_aw_first[r].delete();
    end
    trace_at = env.axi.cycle;
    fx_perf_log::start_trace(trace_at);
    repeat (n_cmds) begin
      int unsigned tree = trees[$urandom_range(trees.size() - 1)];
      fx_cmd c = env.lookup(tree, $urandom_range(99) < insert_pct ? OpInsert : OpSearch);
      int unsigned ring = $urandom_range(NumRings - 1);
      if (c.desc.opcode == OpInsert) c.desc.key = {$urandom, $urandom};
      env.agents[ring].push(c);
      cmds[ring].push_back(c);
    end
    env.drain();
    fx_perf_log::tracing = 0;

    // Every timeline belongs to the command the testbench posted in that place
    if (fx_perf_log::done.size() != n_cmds)
      fx_report::error($sformatf("%0d timelines for %0d commands", fx_perf_log::done.size(), n_cmds));
    foreach (fx_perf_log::done[i]) begin
      fx_perf_rec r = fx_perf_log::done[i];
      if (r.seq >= cmds[r.ring].size() || cmds[r.ring][r.seq].desc.opcode != r.opcode ||
          cmds[r.ring][r.seq].desc.key != r.key || r.seq >= env.mem.desc_arrival[r.ring].size())
        fx_report::error($sformatf("timeline of ring %0d command %0d (op 0x%02h key 0x%016h) matches no posted command",
                                   r.ring, r.seq, r.opcode, r.key));
      else if (r.started == 0 || r.finished == 0 || r.retired == 0 || r.cpl_handed == 0)
        fx_report::error($sformatf("timeline of ring %0d command %0d has a missing boundary", r.ring, r.seq));
    end
    if (fx_report::errors != 0) return;

    // Window from the first cycle with every context in use to the last decode
    window_lo = 0;
    window_hi = 0;
    foreach (fx_perf_log::busy_trace[i])
      if (fx_perf_log::busy_trace[i] == NumContexts) begin
        window_lo = trace_at + i;
        break;
      end
    foreach (fx_perf_log::done[i]) if (fx_perf_log::done[i].decoded > window_hi) window_hi = fx_perf_log::done[i].decoded;
    if (window_lo == 0 || window_hi <= window_lo) begin
      fx_report::error("the contexts never all filled");
      return;
    end
    for (longint unsigned t = window_lo; t <= window_hi; t++)
      if (fx_perf_log::busy_trace[t - trace_at] == NumContexts) full++;
    full_share = real'(full) / (window_hi - window_lo + 1);

    foreach (fx_perf_log::done[i]) begin
      fx_perf_rec r = fx_perf_log::done[i];
      longint unsigned latency = in_engine(r);
      longint unsigned from_arrival = r.cpl_issued - env.mem.desc_arrival[r.ring][r.seq];
      if (r.decoded < window_lo) continue;
      measured.push_back(r);
      sum += latency;
      sum_arrival += from_arrival;
      if (latency > worst) worst = latency;
      if (from_arrival > worst_arrival) worst_arrival = from_arrival;
      if (latency > 600) over++;
      if (r.opcode == OpInsert && latency > worst_insert) worst_insert = latency;
      if (r.opcode == OpSearch && latency > worst_search) worst_search = latency;
    end

    $display("full load: %0d of %0d cycles with all %0d contexts in use (%0.1f%%) from cycle %0d to the last decode at %0d, %0d commands decoded in the window",
             full, window_hi - window_lo + 1, NumContexts, 100.0 * full_share, window_lo, window_hi, measured.size());
    $display("LATENCY_MIX %0d%% INSERT, %0s, 8 rings, decode to completion issue: worst %0d cycles (SEARCH %0d, INSERT %0d), mean %0.1f, %0d of %0d over 600 (target 600)",
             insert_pct, one_tree ? "one tree" : $sformatf("%0d trees", trees.size()), worst, worst_search,
             worst_insert, real'(sum) / measured.size(), over, measured.size());
    $display("  from descriptor arrival (not the target's span): worst %0d cycles, mean %0.1f",
             worst_arrival, real'(sum_arrival) / measured.size());
    print_worst(measured);

    if (full_share < full_load_min)
      fx_report::error($sformatf("the window was at full load for %0.1f%% of its cycles, the test needs %0.0f%%",
                                 100.0 * full_share, 100.0 * full_load_min));
    if (measured.size() < n_cmds * 9 / 10)
      fx_report::error($sformatf("only %0d of %0d commands were decoded at full load", measured.size(), n_cmds));

    // Root splits, from the tree table after the flush of the tree check
    env.check_trees();
    foreach (trees[i]) begin
      bit [31:0] info;
      env.drv.write(fx_regs::TreeSel, trees[i]);
      env.drv.read(fx_regs::TreeInfo, info);
      $display("tree %0d: height %0d before, %0d after", trees[i], height_before[trees[i]], info[3:0]);
      if (info[3:0] > height_before[trees[i]]) root_splits += info[3:0] - height_before[trees[i]];
    end
    if (root_splits == 0) fx_report::error("no root split happened");
    if (worst > 600) fx_report::error($sformatf("a command took %0d cycles from decode, target 600", worst));
  endtask

  // The ten slowest commands, phase by phase
  function void print_worst(fx_perf_rec measured[$]);
    int unsigned order[$];
    bit picked[int unsigned];
    for (int n = 0; n < 10 && n < measured.size(); n++) begin
      int best = -1;
      foreach (measured[i])
        if (!picked.exists(i) && (best < 0 || in_engine(measured[i]) > in_engine(measured[best]))) best = i;
      picked[best] = 1;
      order.push_back(best);
    end
    $display("ten slowest commands, cycles per phase (see the verification document for the boundaries):");
    $display("%4s %5s %6s %4s %4s %6s %6s %9s  %s", "ring", "seq", "op", "ctx", "busy", "total", "arrive", "req/hit",
             fx_perf_log::phase_header());
    foreach (order[n]) begin
      fx_perf_rec r = measured[order[n]];
      longint unsigned arrival = env.mem.desc_arrival[r.ring][r.seq];
      $display("%4d %5d %6s %4d %4d %6d %6d %9s  %s%s", r.ring, r.seq, r.opcode == OpInsert ? "INSERT" : "SEARCH",
               r.ctx, r.busy, in_engine(r), r.cpl_issued - arrival, $sformatf("%0d/%0d", r.node_requests, r.node_hits),
               fx_perf_log::phases(r, arrival),
               r.pass_restarts ? $sformatf(" (%0d pass restarts)", r.pass_restarts) : "");
    end
  endfunction
endclass

// Search port waits while update and scan traffic keep the node cache port busy
class fx_test_cache_port_saturation extends fx_perf_test;
  int unsigned next_out = 20;

  function new(fx_env env);
    super.new(env);
    min_commands = 4000;
  endfunction

  task body();
    int unsigned bound = 36;
    int unsigned searches = 0;
    void'($value$plusargs("PORT_WAIT_BOUND=%d", bound));

    // Trees 10 to 17 take the inserts, so eight update slots descend at once,
    // trees 2 to 5 feed scans and set operations, tree 9 is small and resident
    // for the searches
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 4;
    for (int t = 10; t < 18; t++) env.build(t, 3);
    for (int t = 2; t <= 5; t++) env.build(t, 3);
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.build(9, 2);
    env.hand_in_built();
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 7;
      env.agents[r].cq_log = 7;
      env.agents[r].max_batch = 32;
    end
    env.enable_rings(8'hff);
    warm(9, 6);
    watch();
    fx_perf_log::wait_bound = bound;

    // Rings 0 to 3 insert, rings 4 and 5 scan and merge, rings 6 and 7 search
    for (int round = 0; round < 5; round++) begin
      repeat (400) begin
        fx_cmd c = cmd(OpInsert, $urandom_range(17, 10), {$urandom, $urandom});
        env.agents[$urandom_range(3)].push(c);
      end
      repeat (60) begin
        int unsigned a = $urandom_range(5, 2), b = $urandom_range(5, 2);
        fx_cmd c;
        if ($urandom_range(3) == 0 && next_out < NumTrees - 1) begin
          bit [7:0] ops[3] = '{OpUnion, OpIntersect, OpDifference};
          c = set_cmd(ops[$urandom_range(2)], a, b, next_out++);
        end else begin
          c = scan_cmd(a, env.pick_key(a), '1, 600);
        end
        env.agents[4 + $urandom_range(1)].push(c);
      end
      repeat (400) begin
        env.agents[6 + $urandom_range(1)].push(env.lookup(9, OpSearch));
        searches++;
      end
      env.drain();
    end

    $display("PORT_WAIT search port, request valid to handshake: worst %0d cycles at cycle %0d, %0d of %0d requests over %0d (bound %0d)",
             fx_perf_log::port_worst[0], fx_perf_log::port_worst_at[0], fx_perf_log::port_over[0],
             fx_perf_log::port_requests[0], bound, bound);
    $display("  update port: %0d requests, worst %0d cycles", fx_perf_log::port_requests[1], fx_perf_log::port_worst[1]);
    $display("  scan port: %0d requests, worst %0d cycles", fx_perf_log::port_requests[2], fx_perf_log::port_worst[2]);
    if (fx_perf_log::port_requests[1] == 0 || fx_perf_log::port_requests[2] == 0)
      fx_report::error("the update or the scan port made no request");
    if (fx_perf_log::port_over[0] != 0)
      fx_report::error($sformatf("%0d search port requests waited longer than %0d cycles, worst %0d",
                                 fx_perf_log::port_over[0], bound, fx_perf_log::port_worst[0]));
    env.refresh_keys();
    env.check_trees();
  endtask
endclass
