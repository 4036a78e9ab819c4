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

// 70/30 SEARCH and INSERT with four commands posted on every ring, timed at the ports
class fx_test_latency_mix extends fx_perf_test;
  typedef enum int {
    MixFourTrees,
    MixOneTree,
    MixFullLeaves,
    MixFullLeavesFourTrees,
    MixShortPool,
    MixShortPoolFourTrees
  } mix_e;

  // AVAILABLE at the start of the short-pool mixes
  localparam int unsigned ShortPool = 200;

  mix_e mix;
  int unsigned n_cmds;
  int unsigned per_ring = 4;
  int unsigned insert_pct = 30;
  int unsigned limit = 600;
  int unsigned trees[$];
  bit key_taken[key_t];

  // Every command posted from the start of the mix, per ring in posting order
  fx_cmd cmds[NumRings][$];
  bit in_mix[NumRings][$];
  int unsigned mix_order[NumRings][$];
  fx_cmd mix_cmds[$];
  int unsigned tail_cmds;

  // Kinds of the mix's commands in posting order, 1 for INSERT, on the full-leaf trees
  // and the short pool
  bit insert_deck[$];

  // The whole mix drawn before it starts, on the short pool
  fx_cmd plan[$];

  // Load as software sees it, from the first cycle with every slot posted
  longint unsigned load_from;
  longint unsigned load_to;
  longint unsigned load_full;
  int unsigned load_low;

  // The same with a command posted only once its doorbell write has had its response
  longint unsigned rung_full;
  longint unsigned rung_sum;
  int unsigned rung_low;

  function new(fx_env env, mix_e mix = MixFourTrees);
    super.new(env);
    this.mix = mix;
    n_cmds = (full_leaves() || short_pool()) ? 2000 : 4000;
    min_commands = n_cmds;
  endfunction

  function bit full_leaves();
    return mix == MixFullLeaves || mix == MixFullLeavesFourTrees;
  endfunction

  function bit short_pool();
    return mix == MixShortPool || mix == MixShortPoolFourTrees;
  endfunction

  // Mixes whose trees are read once before, on 60-cycle memory
  function bit warmed();
    return full_leaves() || short_pool();
  endfunction

  function string mix_name();
    case (mix)
      MixOneTree: return "one tree";
      MixFullLeaves: return "one tree of full leaves";
      MixFullLeavesFourTrees: return "4 trees of full leaves";
      MixShortPool: return $sformatf("one tree of random leaves, AVAILABLE %0d", ShortPool);
      MixShortPoolFourTrees: return $sformatf("4 trees of random leaves, AVAILABLE %0d", ShortPool);
      default: return "4 trees";
    endcase
  endfunction

  // Every leaf full under level-1 nodes of random fill. A key count that is
  // not a multiple of 30 is rounded up to whole leaves, so 5,000 keys give
  // 167 leaves and 5,010 keys.
  task build_full_leaves(int unsigned tree, int unsigned keys);
    int unsigned leaves = (keys + NodeEntries - 1) / NodeEntries;
    int unsigned parents = $urandom_range(leaves / MinFill, (leaves + NodeEntries - 1) / NodeEntries);
    int unsigned fills[$];
    int unsigned spare = leaves - MinFill * parents;
    repeat (parents) fills.push_back(MinFill);
    while (spare != 0) begin
      int unsigned i = $urandom_range(parents - 1);
      if (fills[i] < NodeEntries) begin
        fills[i]++;
        spare--;
      end
    end
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = parents;
    env.builder.root_children_max = parents;
    env.builder.inner_fills = fills;
    env.build(tree, 3);
    env.builder.fill = fx_tree_builder::FillRandom;
    $display("tree %0d: height 3, %0d level-1 nodes holding %0d full leaves, %0d keys", tree, parents,
             env.builder.images[tree].levels[0].size(), env.model.trees[tree].size());
    if (env.builder.images[tree].levels[0].size() != leaves || env.model.trees[tree].size() != leaves * NodeEntries)
      fx_report::error("the tree of full leaves was not built as asked");
  endtask

  // Exactly keys keys in leaves of uniform random fill under level-1 nodes
  // of random fill, on ids packed from BUMP so the pool balances
  task build_random_leaves(int unsigned tree, int unsigned keys);
    int unsigned leaf_fills[$], fills[$];
    int unsigned left = keys, parents;
    while (left > MinFill + NodeEntries) begin
      int unsigned fill = $urandom_range(NodeEntries, MinFill);
      leaf_fills.push_back(fill);
      left -= fill;
    end
    if (left > NodeEntries) begin
      leaf_fills.push_back(MinFill);
      left -= MinFill;
    end
    leaf_fills.push_back(left);
    leaf_fills.shuffle();
    parents = $urandom_range(leaf_fills.size() / MinFill, (leaf_fills.size() + NodeEntries - 1) / NodeEntries);
    spread(parents, MinFill, leaf_fills.size(), fills);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = parents;
    env.builder.root_children_max = parents;
    env.builder.leaf_fills = leaf_fills;
    env.builder.inner_fills = fills;
    env.builder.dense_ids = 1;
    env.build(tree, 3);
    env.builder.dense_ids = 0;
    $display("tree %0d: height 3, %0d level-1 nodes holding %0d leaves, %0d keys", tree, parents,
             env.builder.images[tree].levels[0].size(), env.model.trees[tree].size());
    if (env.builder.images[tree].levels[0].size() != leaf_fills.size() || env.model.trees[tree].size() != keys)
      fx_report::error("the tree of random leaves was not built as asked");
  endtask

  // n fills of at least low and at most NodeEntries that add up to total
  function void spread(int unsigned n, int unsigned low, int unsigned total, ref int unsigned fills[$]);
    int unsigned spare = total - n * low;
    if (total < n * low || total > n * NodeEntries) $fatal(1, "%0d entries do not fit %0d nodes", total, n);
    fills.delete();
    repeat (n) fills.push_back(low);
    while (spare != 0) begin
      int unsigned i = $urandom_range(n - 1);
      if (fills[i] < NodeEntries) begin
        fills[i]++;
        spare--;
      end
    end
  endfunction

  // On the short pool the mix is drawn up front, so the nodes its INSERTs
  // can take are known before it runs, and the commands after it are
  // SEARCHes that take none
  function fx_cmd next_cmd(bit timed);
    if (!short_pool()) return draw_cmd(timed, 1);
    if (!timed) return draw_cmd(0, 0);
    if (plan.size() == 0) $fatal(1, "the mix ran past its plan");
    return plan.pop_front();
  endfunction

  // The mix of the full-leaf trees and the short pool takes its kinds from
  // the deck, so exactly insert_pct of it are INSERTs. The other mixes and
  // the commands after the mix draw each kind on its own.
  function fx_cmd draw_cmd(bit timed, bit may_insert);
    int unsigned tree = trees[$urandom_range(trees.size() - 1)];
    bit insert = may_insert && $urandom_range(99) < insert_pct;
    fx_cmd c;
    if (timed && insert_deck.size() != 0) insert = insert_deck.pop_front();
    if (insert) begin
      key_t key;
      c = env.lookup(tree, OpInsert);
      do key = {$urandom, $urandom}; while (key_taken.exists(key));
      key_taken[key] = 1;
      c.desc.key = key;
    end else begin
      c = env.lookup(tree, OpSearch);
      if (warmed()) c.desc.key = env.key_list[tree][$urandom_range(env.key_list[tree].size() - 1)];
    end
    return c;
  endfunction

  // Every ring keeps its next command waiting in the agent, which holds
  // per_ring posted and posts the next in the cycle it sees a completion
  // entry. Commands posted after the last one of the mix only keep the load
  // up until the mix has completed, and are not timed.
  task feed();
    int unsigned issued = 0, first_open = 0;
    load_from = 0;
    load_full = 0;
    load_low = NumRings * per_ring;
    rung_full = 0;
    rung_sum = 0;
    rung_low = NumRings * per_ring;
    while (issued < n_cmds || first_open < mix_cmds.size()) begin
      int unsigned first = $urandom_range(NumRings - 1);
      int unsigned posted = 0, rung = 0;
      for (int i = 0; i < NumRings; i++) begin
        fx_ring_agent agent = env.agents[(first + i) % NumRings];
        if (agent.to_post.size() == 0) begin
          fx_cmd c = next_cmd(issued < n_cmds);
          agent.push(c);
          cmds[agent.ring].push_back(c);
          in_mix[agent.ring].push_back(issued < n_cmds);
          mix_order[agent.ring].push_back(issued);
          if (issued < n_cmds) begin
            mix_cmds.push_back(c);
            issued++;
          end else begin
            tail_cmds++;
          end
        end
      end
      env.cycles(1);

      foreach (env.agents[r]) begin
        posted += env.agents[r].posted.size();
        if (env.agents[r].rung > env.agents[r].consumed) rung += env.agents[r].rung - env.agents[r].consumed;
        if (env.agents[r].posted.size() > per_ring)
          fx_report::error($sformatf("ring %0d holds %0d posted commands", r, env.agents[r].posted.size()));
      end
      if (load_from == 0 && posted == NumRings * per_ring) load_from = env.axi.cycle;
      if (load_from != 0) begin
        load_to = env.axi.cycle;
        if (posted == NumRings * per_ring) load_full++;
        if (posted < load_low) load_low = posted;
        if (rung == NumRings * per_ring) rung_full++;
        if (rung < rung_low) rung_low = rung;
        rung_sum += rung;
      end
      while (first_open < mix_cmds.size() && mix_cmds[first_open].done) first_open++;
    end
    env.drain();
  endtask

  task body();
    int unsigned height_before[int unsigned];
    longint unsigned latency[NumRings][$];
    longint unsigned worst = 0, worst_search = 0, worst_insert = 0, sum = 0, over = 0, measured = 0;
    int unsigned over_first = 0, over_last = 0, over_insert = 0, inserts = 0;
    int unsigned per_tree[int unsigned], over_tree[int unsigned];
    longint unsigned trace_at, node_reads, node_writes, busy_sum = 0, built_reads = 0, built_unread = 0;
    longint unsigned reads_before[bit [31:0]];
    int unsigned root_splits = 0, write_latency;
    bit [31:0] bump_before, depth_before, bump_after, depth_after, available_before, available_after;
    longint unsigned bound = 0;
    int unsigned insert_ok = 0;
    fx_perf_rec slow[$];

    // Every root of the two mixes on random fill is full, so the first split below it splits the root
    env.builder.fill = fx_tree_builder::FillRandom;
    case (mix)
      MixOneTree: begin
        env.builder.root_children_min = 30;
        env.builder.root_children_max = 30;
        trees = '{59};
        env.build(59, 2);
      end
      MixFullLeaves: begin
        trees = '{59};
        build_full_leaves(59, 5000);
      end
      MixFullLeavesFourTrees: begin
        trees = '{59, 60, 61, 62};
        foreach (trees[i]) build_full_leaves(trees[i], 1500);
      end
      MixShortPool: begin
        trees = '{59};
        build_random_leaves(59, 5000);
      end
      MixShortPoolFourTrees: begin
        trees = '{59, 60, 61, 62};
        foreach (trees[i]) build_random_leaves(trees[i], 1500);
      end
      default: begin
        env.builder.root_children_min = 30;
        env.builder.root_children_max = 30;
        trees = '{59, 60, 61, 62};
        env.build(59, 2);
        env.build(60, 2);
        env.builder.root_children_min = 2;
        env.builder.root_children_max = 4;
        env.build(61, 3);
        env.build(62, 3);
      end
    endcase
    foreach (trees[i]) begin
      key_t present[$] = env.key_list[trees[i]];
      height_before[trees[i]] = env.builder.images[trees[i]].height;
      foreach (present[k]) key_taken[present[k]] = 1;
      per_tree[trees[i]] = 0;
      over_tree[trees[i]] = 0;
    end
    env.hand_in_built();
    if (warmed()) begin
      env.mem.read_latency = 60;
      env.mem.read_jitter = 0;
      env.mem.set_backpressure(100);
      if ($value$plusargs("WRITE_LATENCY=%d", write_latency)) env.mem.write_latency = write_latency;
    end
    // Completion entries go back in large batches, so the register port is
    // free for the doorbell that posts each next command
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = 7;
      env.agents[r].cq_log = 7;
      env.agents[r].max_batch = per_ring;
      env.agents[r].max_posted = per_ring;
      env.agents[r].release_batch = 64;
      env.agents[r].release_idle = 1000;
    end
    env.enable_rings(8'hff);
    void'($value$plusargs("INSERT_PCT=%d", insert_pct));
    if (warmed()) begin
      repeat (n_cmds * insert_pct / 100) insert_deck.push_back(1);
      while (insert_deck.size() < n_cmds) insert_deck.push_back(0);
      insert_deck.shuffle();
    end

    // Only the trees of full leaves and of the short pool are read before
    // the mix, and those reads are not timed
    if (warmed()) foreach (trees[i]) warm(trees[i], 0);

    // The short pool must hold whatever the mix's INSERTs can take, so the
    // model expects every one of them to complete OK
    if (short_pool()) begin
      key_t new_keys[int unsigned][$];
      repeat (n_cmds) plan.push_back(draw_cmd(1, 1));
      foreach (plan[i]) if (plan[i].desc.opcode == OpInsert) new_keys[plan[i].desc.tree_a].push_back(plan[i].desc.key);
      foreach (trees[i]) bound += fx_ref_model::most_nodes_taken(env.builder.images[trees[i]], new_keys[trees[i]]);
      $display("the mix's INSERTs can take at most %0d nodes, the pool holds %0d", bound, ShortPool);
      if (bound > ShortPool) $fatal(1, "the mix could run the pool out, so the case is not the one meant");
      env.wait_idle();
      env.drv.read(fx_regs::Bump, bump_before);
      env.drv.read(fx_regs::StackDepth, depth_before);
      env.set_pool_size(bump_before + ShortPool - depth_before);
      env.model.free_nodes = -1;
      env.model.tight = 0;
      env.balance = 1;
      env.drv.read(fx_regs::Available, available_before);
      $display("POOL_SIZE %0d, BUMP %0d, STACK_DEPTH %0d, AVAILABLE %0d", env.pool_size, bump_before, depth_before,
               available_before);
      if (available_before != ShortPool)
        fx_report::error($sformatf("AVAILABLE reads %0d on a pool set to leave %0d", available_before, ShortPool));
    end

    watch();
    for (int r = 0; r < NumRings; r++) begin
      env.mem.desc_arrival[r].delete();
      env.mem.cpl_aw_first[r].delete();
    end
    env.drv.read(fx_regs::Bump, bump_before);
    env.drv.read(fx_regs::StackDepth, depth_before);
    node_reads = env.mem.node_reads;
    node_writes = env.mem.node_write_ids.size();
    foreach (trees[i]) begin
      fx_tree_image img = env.builder.images[trees[i]];
      foreach (img.levels[level])
        foreach (img.levels[level][k]) reads_before[img.levels[level][k].id] = env.mem.reads_of(img.levels[level][k].id);
    end
    trace_at = env.axi.cycle;
    fx_perf_log::start_trace(trace_at);
    feed();
    fx_perf_log::tracing = 0;
    node_reads = env.mem.node_reads - node_reads;
    node_writes = env.mem.node_write_ids.size() - node_writes;
    foreach (reads_before[id]) begin
      built_reads += env.mem.reads_of(id) - reads_before[id];
      if (reads_before[id] == 0) built_unread++;
    end

    // Every descriptor arrived once and every completion was written once
    for (int r = 0; r < NumRings; r++)
      if (env.mem.desc_arrival[r].size() != cmds[r].size() || env.mem.cpl_aw_first[r].size() != cmds[r].size())
        fx_report::error($sformatf("ring %0d: %0d commands posted, %0d descriptors arrived, %0d completion writes",
                                   r, cmds[r].size(), env.mem.desc_arrival[r].size(), env.mem.cpl_aw_first[r].size()));
    if (fx_report::errors != 0) return;

    // Port latency of every command of the mix
    for (int r = 0; r < NumRings; r++)
      for (int n = 0; n < cmds[r].size(); n++) begin
        longint unsigned arrival = env.mem.desc_arrival[r][n], issue = env.mem.cpl_aw_first[r][n];
        if (issue <= arrival) begin
          fx_report::error($sformatf("ring %0d command %0d: completion write at %0d, descriptor at %0d", r, n, issue,
                                     arrival));
          latency[r].push_back(0);
          continue;
        end
        latency[r].push_back(issue - arrival);
        if (!in_mix[r][n]) continue;
        measured++;
        sum += issue - arrival;
        per_tree[cmds[r][n].desc.tree_a]++;
        if (cmds[r][n].desc.opcode == OpInsert) inserts++;
        if (issue - arrival > worst) worst = issue - arrival;
        if (issue - arrival > limit) begin
          if (over == 0 || mix_order[r][n] < over_first) over_first = mix_order[r][n];
          if (mix_order[r][n] > over_last) over_last = mix_order[r][n];
          over++;
          over_tree[cmds[r][n].desc.tree_a]++;
          if (cmds[r][n].desc.opcode == OpInsert) over_insert++;
        end
        if (cmds[r][n].desc.opcode == OpInsert && issue - arrival > worst_insert) worst_insert = issue - arrival;
        if (cmds[r][n].desc.opcode == OpSearch && issue - arrival > worst_search) worst_search = issue - arrival;
      end

    // Each timeline of the monitor belongs to the command posted in that place and ends at its completion write
    if (fx_perf_log::done.size() != mix_cmds.size() + tail_cmds)
      fx_report::error($sformatf("%0d timelines for %0d commands", fx_perf_log::done.size(),
                                 mix_cmds.size() + tail_cmds));
    foreach (fx_perf_log::done[i]) begin
      fx_perf_rec r = fx_perf_log::done[i];
      if (r.seq >= cmds[r.ring].size() || cmds[r.ring][r.seq].desc.opcode != r.opcode ||
          cmds[r.ring][r.seq].desc.key != r.key)
        fx_report::error($sformatf("timeline of ring %0d command %0d (op 0x%02h key 0x%016h) matches no posted command",
                                   r.ring, r.seq, r.opcode, r.key));
      else if (r.started == 0 || r.finished == 0 || r.retired == 0 || r.cpl_handed == 0)
        fx_report::error($sformatf("timeline of ring %0d command %0d has a missing boundary", r.ring, r.seq));
      else if (r.cpl_issued != env.mem.cpl_aw_first[r.ring][r.seq])
        fx_report::error($sformatf("timeline of ring %0d command %0d ends at %0d, its completion write at %0d",
                                   r.ring, r.seq, r.cpl_issued, env.mem.cpl_aw_first[r.ring][r.seq]));
      else if (in_mix[r.ring][r.seq])
        slow.push_back(r);
    end
    if (fx_report::errors != 0) return;

    for (longint unsigned t = load_from; t <= load_to && t - trace_at < fx_perf_log::busy_trace.size(); t++)
      busy_sum += fx_perf_log::busy_trace[t - trace_at];
    $display("load: %0d commands posted in %0d of %0d cycles (%0.1f%%) from cycle %0d to the last completion of the mix at %0d, never fewer than %0d, %0d commands posted after the mix to hold it",
             NumRings * per_ring, load_full, load_to - load_from + 1,
             100.0 * load_full / (load_to - load_from + 1), load_from, load_to, load_low, tail_cmds);
    $display("  counting a command from its doorbell's write response: %0d posted in %0d cycles (%0.1f%%), mean %0.1f, never fewer than %0d",
             NumRings * per_ring, rung_full, 100.0 * rung_full / (load_to - load_from + 1),
             real'(rung_sum) / (load_to - load_from + 1), rung_low);
    $display("  contexts in use over the same cycles: mean %0.1f of %0d; %0d node reads and %0d node writes during the run",
             real'(busy_sum) / (load_to - load_from + 1), NumContexts, node_reads, node_writes);
    $display("  %0d of the node reads were of the %0d nodes built before the mix, of which %0d were not read before it",
             built_reads, reads_before.num(), built_unread);
    $display("  the mix: %0d SEARCH and %0d INSERT", measured - inserts, inserts);
    $display("LATENCY_MIX %0d%% INSERT, %0s, %0d posted on each of 8 rings, last descriptor beat to completion write: worst %0d cycles (SEARCH %0d, INSERT %0d), mean %0.1f, %0d of %0d over %0d (target %0d)",
             insert_pct, mix_name(), per_ring, worst, worst_search, worst_insert, real'(sum) / measured, over,
             measured, limit, limit);
    $display("  over %0d cycles: %0d of %0d commands, %0d INSERT and %0d SEARCH", limit, over, measured, over_insert,
             over - over_insert);
    if (trees.size() > 1)
      foreach (trees[i])
        $display("  tree %0d: %0d commands, %0d over %0d", trees[i], per_tree[trees[i]], over_tree[trees[i]], limit);
    if (over != 0)
      $display("  the commands over %0d cycles lie between numbers %0d and %0d of the mix in posting order",
               limit, over_first + 1, over_last + 1);
    print_worst(slow);

    // Tree walk after the flush, then the splits
    env.check_trees();
    env.drv.read(fx_regs::Bump, bump_after);
    env.drv.read(fx_regs::StackDepth, depth_after);
    $display("nodes taken by splits: %0d", (bump_after - bump_before) + (depth_before - depth_after));
    if ((bump_after - bump_before) + (depth_before - depth_after) == 0) fx_report::error("no node was split");
    if (short_pool()) begin
      longint unsigned taken = (bump_after - bump_before) + (depth_before - depth_after);
      for (int r = 0; r < NumRings; r++)
        for (int n = 0; n < cmds[r].size(); n++)
          if (in_mix[r][n] && cmds[r][n].desc.opcode == OpInsert && cmds[r][n].cpl.status == StatusOk) insert_ok++;
      env.drv.read(fx_regs::Available, available_after);
      $display("INSERTs of the mix: %0d of %0d OK; AVAILABLE %0d before and %0d after, %0d nodes taken (at most %0d)",
               insert_ok, inserts, available_before, available_after, taken, bound);
      if (insert_ok != inserts)
        fx_report::error($sformatf("%0d of %0d INSERTs on the short pool did not complete OK", inserts - insert_ok,
                                   inserts));
      if (taken > bound)
        fx_report::error($sformatf("the mix took %0d nodes, new keys can take at most %0d", taken, bound));
      if (longint'(available_after) != longint'(available_before) - longint'(taken))
        fx_report::error($sformatf("AVAILABLE went from %0d to %0d while %0d nodes were taken", available_before,
                                   available_after, taken));
    end
    foreach (trees[i]) begin
      bit [31:0] info;
      env.drv.write(fx_regs::TreeSel, trees[i]);
      env.drv.read(fx_regs::TreeInfo, info);
      $display("tree %0d: height %0d before, %0d after", trees[i], height_before[trees[i]], info[3:0]);
      if (info[3:0] > height_before[trees[i]]) root_splits += info[3:0] - height_before[trees[i]];
    end
    if (!warmed() && root_splits == 0) fx_report::error("no root split happened");
    if (warmed() && inserts != n_cmds * insert_pct / 100)
      fx_report::error($sformatf("the mix holds %0d INSERTs, expected %0d", inserts, n_cmds * insert_pct / 100));
    if (load_full < 0.9 * (load_to - load_from + 1))
      fx_report::error($sformatf("all %0d commands were posted in only %0.1f%% of the cycles, the test needs 90%%",
                                 NumRings * per_ring, 100.0 * load_full / (load_to - load_from + 1)));
    if (worst > limit)
      fx_report::error($sformatf("%0d of %0d commands took over %0d cycles, worst %0d", over, measured, limit, worst));
  endtask

  // The ten slowest commands of the mix, phase by phase
  function void print_worst(fx_perf_rec timed[$]);
    timed.sort() with (item.cpl_issued - env.mem.desc_arrival[item.ring][item.seq]);
    timed.reverse();
    $display("ten slowest commands, cycles per phase (see the verification document for the boundaries):");
    $display("%4s %5s %6s %4s %4s %4s %6s %9s %6s  %s", "ring", "seq", "op", "tree", "ctx", "busy", "total",
             "req/hit", "parked", fx_perf_log::phase_header());
    for (int n = 0; n < 10 && n < timed.size(); n++) begin
      fx_perf_rec r = timed[n];
      longint unsigned arrival = env.mem.desc_arrival[r.ring][r.seq];
      $display("%4d %5d %6s %4d %4d %4d %6d %9s %6d  %s%s", r.ring, r.seq, r.opcode == OpInsert ? "INSERT" : "SEARCH",
               r.tree, r.ctx, r.busy, r.cpl_issued - arrival, $sformatf("%0d/%0d", r.node_requests, r.node_hits),
               r.parked, fx_perf_log::phases(r, arrival),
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
