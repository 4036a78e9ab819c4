// Testbench environment: reset, configuration, trees, traffic and final checks

class fx_env;
  virtual fx_axi_if axi;
  virtual fx_axil_if lite;
  fx_axi_mem mem;
  fx_axil_driver drv;
  fx_ref_model model;
  fx_tree_builder builder;
  fx_tree_checker tree_check;
  fx_scoreboard sb;
  fx_ring_agent agents[NumRings];

  key_t key_list[NumTrees][$];
  bit tree_used[NumTrees];
  int unsigned trees_in_use[$];
  int unsigned trees_built[$];
  bit tree_built[NumTrees];
  bit rings_started;
  longint unsigned tree_checks;
  bit [31:0] int_enable = '0;
  string test_name;

  // Pool size software programs, and whether tree checks also balance the pool
  longint unsigned pool_size = fx_layout::PoolNodes;
  bit balance;
  longint unsigned balance_checks;
  bit [47:0] scan_next = fx_layout::ScanBase;

  function new(virtual fx_axi_if axi, virtual fx_axil_if lite);
    this.axi = axi;
    this.lite = lite;
    mem = new(axi);
    drv = new(lite);
    model = new();
    sb = new(model);
    sb.mem = mem;
    builder = new(mem, model, fx_layout::PoolBase);
    tree_check = new(mem, model);
    mem.pool_base = fx_layout::PoolBase;
    mem.pool_nodes = fx_layout::PoolNodes;
    mem.free_list_base = fx_layout::FreeListBase;
    tree_check.pool_base = fx_layout::PoolBase;
    tree_check.pool_nodes = fx_layout::PoolNodes;
    foreach (agents[r]) agents[r] = new(r, drv, mem, sb, axi);
  endfunction

  task cycles(int unsigned n);
    repeat (n) @(posedge axi.clk);
  endtask

  task reset(int unsigned low_cycles = 8);
    axi.rst_n <= 0;
    cycles(low_cycles);
    axi.rst_n <= 1;
    cycles(4);
  endtask

  // rst_n is driven high and then low at time zero, so the asynchronous reset
  // sees a falling edge even where the design starts from random two-state flops.
  task start();
    drv.init();
    axi.rst_n = 1;
    axi.rst_n <= 0;
    fork
      mem.run();
    join_none
    cycles(8);
    axi.rst_n <= 1;
    cycles(4);
    configure();
  endtask

  // Global registers that software sets once. The pool and free-list
  // registers take writes only while the engine is idle.
  task configure();
    wait_idle();
    drv.write(fx_regs::PoolBaseLo, fx_layout::PoolBase[31:0]);
    drv.write(fx_regs::PoolBaseHi, fx_layout::PoolBase[47:32]);
    drv.write(fx_regs::PoolSize, pool_size);
    drv.write(fx_regs::FreeListBaseLo, fx_layout::FreeListBase[31:0]);
    drv.write(fx_regs::FreeListBaseHi, fx_layout::FreeListBase[47:32]);
    drv.write(fx_regs::IntEnable, int_enable);
    expect_reg(fx_regs::PoolBaseLo, fx_layout::PoolBase[31:0], 32'hffff_fe00, "POOL_BASE_LO configured");
    expect_reg(fx_regs::PoolSize, pool_size, '1, "POOL_SIZE configured");
    expect_reg(fx_regs::FreeListBaseLo, fx_layout::FreeListBase[31:0], 32'hffff_ff80, "FREE_LIST_BASE_LO configured");
  endtask

  task set_pool_size(longint unsigned nodes);
    pool_size = nodes;
    mem.pool_nodes = nodes;
    tree_check.pool_nodes = nodes;
    wait_idle();
    drv.write(fx_regs::PoolSize, nodes);
    expect_reg(fx_regs::PoolSize, nodes, '1, "POOL_SIZE taken while idle");
  endtask

  function void use_tree(int unsigned tree);
    if (!tree_used[tree]) trees_in_use.push_back(tree);
    tree_used[tree] = 1;
  endfunction

  // Lookup keys follow the model after updates
  function void refresh_keys();
    foreach (trees_in_use[i]) begin
      int unsigned t = trees_in_use[i];
      key_list[t].delete();
      foreach (model.trees[t].kv[k]) key_list[t].push_back(k);
    end
  endfunction

  // A fresh scan output buffer for up to span bytes, filled with the guard
  // pattern and fenced by 32 guard bytes on each side
  function bit [47:0] scan_buffer(longint unsigned span);
    bit [47:0] base = scan_next + 32 + 16 * $urandom_range(255);
    for (longint unsigned i = 0; i < span + 64; i++) mem.write_byte(base - 32 + i, fx_guard_byte(base - 32 + i));
    mem.add_scan_buffer(base, base + span);
    scan_next = (base + span + 64 + 4095) & ~48'hfff;
    return base;
  endfunction

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    drv.read(addr, data);
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] expect_value, bit [31:0] mask, string what);
    bit [31:0] data;
    drv.read(addr, data);
    if ((data & mask) != (expect_value & mask))
      fx_report::error($sformatf("register 0x%03h (%s): read 0x%08h, expected 0x%08h under mask 0x%08h",
                                 addr, what, data, expect_value, mask));
  endtask

  task wait_idle(int unsigned limit = 200000);
    bit [31:0] status;
    int unsigned polls = 0;
    do begin
      drv.read(fx_regs::Status, status);
      if (++polls > limit / 8) $fatal(1, "STATUS.IDLE never set (STATUS 0x%08h)", status);
    end while (!status[0]);
  endtask

  // Build trees in memory, set BUMP past them, hand them in while idle.
  // Once the rings have run, the engine may have taken ids from BUMP, so a
  // build waits for IDLE and keeps the builder off every id below it.
  task build(int unsigned tree, int unsigned height);
    if (rings_started) begin
      bit [31:0] bump;
      wait_idle();
      drv.read(fx_regs::Bump, bump);
      builder.engine_bump(bump);
    end
    void'(builder.build(tree, height));
    sb.images[tree] = builder.images[tree];
    key_list[tree].delete();
    foreach (model.trees[tree].kv[k]) key_list[tree].push_back(k);
    if (!tree_used[tree]) trees_in_use.push_back(tree);
    tree_used[tree] = 1;
    if (!tree_built[tree]) trees_built.push_back(tree);
    tree_built[tree] = 1;
  endtask

  // Only trees built since the last hand-in go in. Any other tree may have
  // been changed by the engine, and its build-time image is stale.
  task hand_in_built();
    bit [31:0] bump;
    wait_idle();
    drv.read(fx_regs::Bump, bump);
    if (builder.bump > bump) bump = builder.bump;
    drv.write(fx_regs::Bump, bump);
    expect_reg(fx_regs::Bump, bump, '1, "BUMP past the built trees");
    foreach (trees_built[i]) begin
      hand_in(trees_built[i]);
      tree_built[trees_built[i]] = 0;
    end
    trees_built.delete();
    tree_check.bump = bump;
  endtask

  task hand_in(int unsigned tree);
    fx_tree_image img = builder.images[tree];
    drv.write(fx_regs::TreeSel, tree);
    drv.write(fx_regs::TreeRoot, img.root);
    drv.write(fx_regs::TreeInfo, img.height | (1 << 8));
    drv.write(fx_regs::TreeCmd, 1);
    expect_reg(fx_regs::TreeRoot, img.root, '1, $sformatf("root of tree %0d", tree));
    expect_reg(fx_regs::TreeInfo, img.height | (1 << 8), 32'h10f, $sformatf("height and pin of tree %0d", tree));
  endtask

  task enable_rings(int unsigned mask = 8'hff);
    bit [31:0] ctrl;
    rings_started = 1;
    for (int r = 0; r < NumRings; r++) if (mask[r]) agents[r].setup();
    drv.read(fx_regs::Ctrl, ctrl);
    drv.write(fx_regs::Ctrl, ctrl | 1);
    for (int r = 0; r < NumRings; r++)
      if (mask[r] && !agents[r].running) begin
        automatic int rr = r;
        fork
          agents[rr].run();
        join_none
      end
  endtask

  task stop_agents();
    bit any;
    foreach (agents[r]) agents[r].stop = 1;
    do begin
      cycles(1);
      any = 0;
      foreach (agents[r]) if (agents[r].running) any = 1;
    end while (any);
  endtask

  // Random key for a lookup: existing, neighbour, edge or anywhere
  function key_t pick_key(int unsigned tree);
    int unsigned n = key_list[tree].size();
    case ($urandom_range(9))
      0, 1, 2, 3: return n ? key_list[tree][$urandom_range(n - 1)] : {$urandom, $urandom};
      4: return n ? key_list[tree][$urandom_range(n - 1)] + 1 : 1;
      5: return n ? key_list[tree][$urandom_range(n - 1)] - 1 : '1;
      6: return $urandom_range(1) ? 64'h0 : '1;
      7: return n ? ($urandom_range(1) ? key_list[tree][0] : key_list[tree][n-1]) : 0;
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // A lookup command of a random kind on tree
  function fx_cmd lookup(int unsigned tree, bit [7:0] opcode = 0);
    fx_cmd c = new();
    bit [7:0] ops[6] = '{OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount};
    c.desc.opcode = opcode ? opcode : ops[$urandom_range(5)];
    c.desc.tree_a = tree;
    c.desc.tag = $urandom;
    c.desc.key = pick_key(tree);
    if (c.desc.opcode == OpCount) begin
      case ($urandom_range(3))
        0: c.desc.upper_key = c.desc.key + $urandom_range(100000);
        1: c.desc.upper_key = pick_key(tree);
        2: c.desc.upper_key = '1;
        default: c.desc.upper_key = c.desc.key;
      endcase
    end else begin
      c.desc.upper_key = {$urandom, $urandom};
    end

    // Fields the command does not use carry junk
    c.desc.value = {$urandom, $urandom};
    c.desc.out_addr = {$urandom, $urandom};
    c.desc.tree_b = $urandom;
    c.desc.tree_out = $urandom;
    c.desc.max_count = $urandom;
    c.desc.reserved0 = $urandom;
    c.desc.reserved1 = $urandom;
    c.desc.flags.reserved = $urandom;
    return c;
  endfunction

  task wait_agents(int unsigned limit = 2000000);
    longint unsigned start = axi.cycle;
    forever begin
      bit any = 0;
      foreach (agents[r]) if (agents[r].busy()) any = 1;
      if (!any) break;
      if (axi.cycle - start > limit) begin
        foreach (agents[r])
          if (agents[r].busy()) begin
            $display("ring %0d: %0d to post, %0d posted and not completed, %0d done", r,
                     agents[r].to_post.size(), agents[r].posted.size(), agents[r].done_list.size());
            if (agents[r].posted.size() != 0) $display("  oldest: %s", agents[r].posted[0].sprint());
          end
        $fatal(1, "commands did not complete within %0d cycles", limit);
      end
      cycles(1);
    end
  endtask

  // Every agent empty, engine idle, results replayed
  task drain();
    wait_agents();
    wait_idle();
    sb.replay();
  endtask

  // Flush, then walk every tree in use from the tree table
  task check_trees();
    bit [31:0] ctrl, status, root, info;
    int unsigned polls = 0;
    wait_idle();
    drv.read(fx_regs::Ctrl, ctrl);
    drv.write(fx_regs::Ctrl, ctrl | 2);
    do begin
      drv.read(fx_regs::Status, status);
      drv.read(fx_regs::Ctrl, ctrl);
      if (++polls > 10000) $fatal(1, "flush did not finish");
    end while (status[2] || ctrl[1] || !status[0]);
    drv.read(fx_regs::Bump, tree_check.bump);
    foreach (trees_in_use[i]) begin
      int unsigned t = trees_in_use[i];
      int unsigned n;
      drv.write(fx_regs::TreeSel, t);
      drv.read(fx_regs::TreeRoot, root);
      drv.read(fx_regs::TreeInfo, info);
      n = tree_check.check(t, root, info[3:0]);
      foreach (tree_check.problems[j]) fx_report::error($sformatf("tree check: %s", tree_check.problems[j]));
    end
    tree_checks++;
    if (balance) pool_balance();
  endtask

  // After a flush: every id below POOL_SIZE is reachable from exactly one
  // root, in limbo, on the free stack or never used, and no free id is reachable
  task pool_balance();
    bit [31:0] size, bump, depth, limbo, root, info;
    bit reached[bit [31:0]];
    longint unsigned total;
    int unsigned problems = 0;
    drv.read(fx_regs::PoolSize, size);
    drv.read(fx_regs::Bump, bump);
    drv.read(fx_regs::StackDepth, depth);
    drv.read(fx_regs::LimboCount, limbo);
    for (int t = 0; t < NumTrees; t++) begin
      bit [31:0] level_ids[$];
      drv.write(fx_regs::TreeSel, t);
      drv.read(fx_regs::TreeRoot, root);
      drv.read(fx_regs::TreeInfo, info);
      if (info[3:0] == 0) continue;
      level_ids.push_back(root);
      for (int level = info[3:0] - 1; level >= 0 && level_ids.size() != 0; level--) begin
        bit [31:0] below[$];
        foreach (level_ids[i]) begin
          bit [31:0] id = level_ids[i];
          fx_node_t n;
          if (id >= size) begin
            if (problems++ < 10) fx_report::error($sformatf("pool balance: tree %0d reaches node %0d, POOL_SIZE %0d", t, id, size));
            continue;
          end
          if (reached.exists(id)) begin
            if (problems++ < 10) fx_report::error($sformatf("pool balance: node %0d reached twice (tree %0d)", id, t));
            continue;
          end
          reached[id] = 1;
          n = mem.read_block(fx_layout::PoolBase + 512 * id, 16);
          if (level > 0)
            for (int e = 0; e < n.header.fill && e < NodeEntries; e++) begin
              fx_child_t child = n.entries[e].value;
              below.push_back(child.id);
            end
        end
        level_ids = below;
      end
    end

    // The whole stack sits in the free-list region after a flush, 4 bytes an id
    begin
      bit on_stack[bit [31:0]];
      for (longint unsigned i = 0; i < depth; i++) begin
        bit [31:0] id;
        for (int b = 0; b < 4; b++) id[8*b +: 8] = mem.read_byte(fx_layout::FreeListBase + 4 * i + b);
        if (id >= bump || reached.exists(id) || on_stack.exists(id)) begin
          if (problems++ < 10)
            fx_report::error($sformatf("pool balance: free-list entry %0d holds node %0d (BUMP %0d, %s)", i, id, bump,
                                       reached.exists(id) ? "reachable" : on_stack.exists(id) ? "listed twice" : "not below BUMP"));
        end
        on_stack[id] = 1;
      end
    end

    total = reached.num() + limbo + depth + (size - bump);
    $display("pool balance: %0d reachable + %0d limbo + %0d free stack + %0d never used = %0d, POOL_SIZE %0d",
             reached.num(), limbo, depth, size - bump, total, size);
    if (bump > size) fx_report::error($sformatf("pool balance: BUMP %0d above POOL_SIZE %0d", bump, size));
    if (total != size) fx_report::error($sformatf("pool balance: %0d nodes accounted, POOL_SIZE %0d", total, size));
    balance_checks++;
  endtask

  function longint unsigned completed();
    longint unsigned n = 0;
    foreach (agents[r]) n += agents[r].done_list.size();
    return n;
  endfunction

  task finish(longint unsigned min_commands);
    sb.replay();
    stop_agents();
    sb.print_stats();
    $display("memory: %0d read beats, %0d node reads, %0d descriptor fetches, %0d tree checks",
             mem.r_beats, mem.node_reads, mem.fetch_reads, tree_checks);
    if (balance_checks != 0 || mem.free_list_reads != 0 || mem.free_list_writes != 0)
      $display("pool: %0d balance checks, %0d free-list reads, %0d free-list writes", balance_checks,
               mem.free_list_reads, mem.free_list_writes);
    if (sb.checked < min_commands)
      fx_report::error($sformatf("only %0d commands checked, test needs %0d", sb.checked, min_commands));
    foreach (sb.pending[t])
      if (sb.pending[t].size() != 0) fx_report::error($sformatf("tree %0d has unreplayed completions", t));
    if (fx_report::errors == 0) $display("PASSED %s", test_name);
    else $display("FAILED %s: %0d errors", test_name, fx_report::errors);
    $finish;
  endtask
endclass
