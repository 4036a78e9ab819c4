// Resets under traffic, fatal read errors, faulty tree images and read errors of scans and set operations

class fx_error_test extends fx_update_test;
  longint unsigned fatal_cycle;
  bit fatal_seen;

  function new(fx_env env);
    super.new(env);
  endfunction

  // Tree table entry with a chosen pin bit, for trees already in memory
  task hand_in_pin(int unsigned tree, bit [31:0] root, int unsigned height, bit pin);
    env.drv.write(fx_regs::TreeSel, tree);
    env.drv.write(fx_regs::TreeRoot, root);
    env.drv.write(fx_regs::TreeInfo, height | (pin << 8));
    env.drv.write(fx_regs::TreeCmd, 1);
    env.expect_reg(fx_regs::TreeRoot, root, '1, $sformatf("root of tree %0d", tree));
    env.expect_reg(fx_regs::TreeInfo, height | (pin << 8), 32'h10f, $sformatf("height and pin of tree %0d", tree));
  endtask

  task drain_within(int unsigned limit);
    env.wait_agents(limit);
    env.wait_idle();
    env.sb.replay();
  endtask

  function void forget_tree(int unsigned tree);
    foreach (env.trees_in_use[i])
      if (env.trees_in_use[i] == tree) begin
        env.trees_in_use.delete(i);
        break;
      end
    env.tree_used[tree] = 0;
  endfunction

  // A height-2 tree on the given ids, root first, 20 keys a leaf
  function fx_tree_image build_at(int unsigned tree, bit [31:0] ids[$]);
    fx_tree_image img = new();
    fx_node root = new(1);
    key_t pool[key_t];
    key_t keys[$];
    int unsigned leaves = ids.size() - 1;
    img.tree = tree;
    img.height = 2;
    img.levels = new[2];
    img.root = ids[0];
    env.model.trees[tree].clear();
    while (pool.num() < 20 * leaves) pool[{$urandom, $urandom}] = 1;
    foreach (pool[k]) keys.push_back(k);
    root.id = ids[0];
    root.low_inf = 1;
    root.high_inf = 1;
    root.high = '1;
    for (int i = 0; i < leaves; i++) begin
      fx_node leaf = new(0);
      leaf.id = ids[i + 1];
      for (int j = 0; j < 20; j++) begin
        key_t value = {$urandom, $urandom};
        leaf.keys.push_back(keys[20 * i + j]);
        leaf.vals.push_back(value);
        env.model.trees[tree].put(keys[20 * i + j], value);
      end
      leaf.count = 20;
      leaf.low_inf = (i == 0);
      leaf.low = (i == 0) ? 0 : leaf.keys[0];
      leaf.high_inf = (i == leaves - 1);
      leaf.high = (i == leaves - 1) ? '1 : keys[20 * (i + 1)];
      if (i > 0) img.levels[0][i - 1].right = leaf.id;
      root.children.push_back(leaf);
      root.keys.push_back(leaf.low);
      root.vals.push_back({leaf.count, leaf.id});
      img.levels[0].push_back(leaf);
    end
    root.count = 20 * leaves;
    img.levels[1].push_back(root);
    foreach (img.levels[l, i]) begin
      fx_node n = img.levels[l][i];
      env.mem.write_block(env.mem.pool_base + 512 * n.id, fx_tree_builder::pack(n, tree), 16);
      img.node_count++;
    end
    env.builder.images[tree] = img;
    env.sb.images[tree] = img;
    env.use_tree(tree);
    env.key_list[tree].delete();
    foreach (env.model.trees[tree].kv[k]) env.key_list[tree].push_back(k);
    return img;
  endfunction

  function void node_error(fx_node n);
    bit [47:0] base = env.mem.pool_base + 512 * n.id;
    env.mem.add_error(base, base + 512, fx_axi_mem::KindNodeRead);
    env.sb.bad_nodes[n.id] = 1;
  endfunction

  // First cycle in which irq is high
  task watch_irq();
    fatal_seen = 0;
    fork
      begin
        while (env.axi.irq !== 1'b1) @(posedge env.axi.clk);
        fatal_cycle = env.axi.cycle;
        fatal_seen = 1;
      end
    join_none
  endtask

  // Register port quiet while the synchronized reset is asserted
  function void expect_lite_quiet(string when);
    if (env.lite.awready !== 1'b0 || env.lite.wready !== 1'b0 || env.lite.arready !== 1'b0 ||
        env.lite.bvalid !== 1'b0 || env.lite.rvalid !== 1'b0)
      fx_report::error($sformatf("register port not quiet %s (awready %b wready %b arready %b bvalid %b rvalid %b)",
                                 when, env.lite.awready, env.lite.wready, env.lite.arready, env.lite.bvalid,
                                 env.lite.rvalid));
  endfunction

  // Reset with the memory path, then a read of ID, a write to a ring
  // register or both, presented in the first cycle after the release
  task reset_with_access(bit read, bit write, string when);
    int unsigned low = $urandom_range(12, 3);
    int unsigned ring = $urandom_range(NumRings - 1);
    bit [31:0] base = {$urandom} & 32'hffff_ffc0;
    bit read_first, write_first;
    env.axi.rst_n <= 0;
    repeat (low) begin
      @(posedge env.axi.clk);
      expect_lite_quiet($sformatf("with rst_n low (%s)", when));
    end
    env.axi.rst_n <= 1;
    @(posedge env.axi.clk);
    expect_lite_quiet($sformatf("in the first synchronizer cycle (%s)", when));
    @(posedge env.axi.clk);

    fork
      if (read) begin
        bit [31:0] data;
        env.lite.arvalid <= 1;
        env.lite.araddr <= fx_regs::Id;
        env.lite.rready <= 1;
        @(posedge env.axi.clk);
        read_first = env.lite.arready === 1'b1;
        while (env.lite.arready !== 1'b1) @(posedge env.axi.clk);
        env.lite.arvalid <= 0;
        do @(posedge env.axi.clk); while (env.lite.rvalid !== 1'b1);
        data = env.lite.rdata;
        env.lite.rready <= 0;
        if (!read_first) fx_report::error($sformatf("register read presented in the first cycle after reset was not accepted in it (%s)", when));
        if (data != 32'h4658_0001) fx_report::error($sformatf("ID read 0x%08h after reset (%s)", data, when));
      end
      if (write) begin
        bit aw_done = 0, w_done = 0;
        env.lite.awvalid <= 1;
        env.lite.awaddr <= fx_regs::ring(ring, fx_regs::SqBaseLo);
        env.lite.wvalid <= 1;
        env.lite.wdata <= base;
        env.lite.wstrb <= 4'hf;
        env.lite.bready <= 1;
        @(posedge env.axi.clk);
        write_first = env.lite.awready === 1'b1 && env.lite.wready === 1'b1;
        forever begin
          if (env.lite.awready === 1'b1) begin
            aw_done = 1;
            env.lite.awvalid <= 0;
          end
          if (env.lite.wready === 1'b1) begin
            w_done = 1;
            env.lite.wvalid <= 0;
          end
          if (aw_done && w_done) break;
          @(posedge env.axi.clk);
        end
        do @(posedge env.axi.clk); while (env.lite.bvalid !== 1'b1);
        env.lite.bready <= 0;
        if (!write_first) fx_report::error($sformatf("ring register write presented in the first cycle after reset was not accepted in it (%s)", when));
      end
    join
    $display("%s: first-cycle read presented %0b taken %0b, ring write presented %0b taken %0b", when, read, read_first,
             write, write_first);
    @(posedge env.axi.clk);
    if (write)
      env.expect_reg(fx_regs::ring(ring, fx_regs::SqBaseLo), base, '1,
                     $sformatf("SQ_BASE_LO of ring %0d written in the first cycle (%s)", ring, when));
  endtask

  // What reset leaves: every tree empty, counters and rings at zero
  task expect_reset_state(string when);
    env.expect_reg(fx_regs::Ctrl, 0, '1, {"CTRL ", when});
    env.expect_reg(fx_regs::Status, 1, 32'h1f, {"STATUS ", when});
    env.expect_reg(fx_regs::FatalCause, 0, '1, {"FATAL_CAUSE ", when});
    env.expect_reg(fx_regs::IntStatus, 0, '1, {"INT_STATUS ", when});
    env.expect_reg(fx_regs::Bump, 0, '1, {"BUMP ", when});
    env.expect_reg(fx_regs::StackDepth, 0, '1, {"STACK_DEPTH ", when});
    env.expect_reg(fx_regs::LimboCount, 0, '1, {"LIMBO_COUNT ", when});
    for (int t = 0; t < NumTrees; t++) begin
      env.drv.write(fx_regs::TreeSel, t);
      env.expect_reg(fx_regs::TreeRoot, NodeNone, '1, $sformatf("root of tree %0d %s", t, when));
      env.expect_reg(fx_regs::TreeInfo, 32'h100, 32'h10f, $sformatf("height and pin of tree %0d %s", t, when));
      env.expect_reg(fx_regs::TreeCsn, 0, '1, $sformatf("CSN of tree %0d %s", t, when));
    end
    for (int r = 0; r < NumRings; r++) begin
      env.expect_reg(fx_regs::ring(r, fx_regs::RingCtrl), 0, 1, $sformatf("RING_CTRL of ring %0d %s", r, when));
      env.expect_reg(fx_regs::ring(r, fx_regs::SqHead), 0, '1, $sformatf("SQ_HEAD of ring %0d %s", r, when));
      env.expect_reg(fx_regs::ring(r, fx_regs::CqTail), 0, '1, $sformatf("CQ_TAIL of ring %0d %s", r, when));
    end
  endtask

  // The software side forgets what the reset cut off
  function void forget_traffic();
    foreach (env.agents[r]) begin
      env.agents[r].to_post.delete();
      env.agents[r].posted.delete();
    end
    env.model.reset();
    env.sb.reset();
    foreach (env.trees_in_use[i]) env.key_list[env.trees_in_use[i]].delete();
  endfunction

  // Halt checks after a fatal node read error: status, cause, interrupt, no
  // fetch after the halt, nothing posted later completes and the port goes quiet
  task check_halt(int unsigned tree, bit [31:0] tree_nodes[$], string what);
    bit [31:0] status, cause, ints, heads[NumRings];
    longint unsigned done_at, fetches, writes[fx_axi_mem::kind_e], halt_cycle;
    int unsigned trees[$];
    env.cycles(3000);
    env.read_reg(fx_regs::Status, status);
    env.read_reg(fx_regs::FatalCause, cause);
    env.read_reg(fx_regs::IntStatus, ints);
    $display("%s: STATUS 0x%0h FATAL_CAUSE 0x%0h INT_STATUS 0x%08h irq %0b", what, status, cause, ints, env.axi.irq);
    if (!status[1]) fx_report::error($sformatf("%s: STATUS.FATAL not set", what));
    if (cause != 32'h4) fx_report::error($sformatf("%s: FATAL_CAUSE 0x%0h, expected 0x4", what, cause));
    if (!ints[16]) fx_report::error($sformatf("%s: INT_STATUS bit 16 not set", what));
    if (env.axi.irq !== 1'b1 || !fatal_seen) fx_report::error($sformatf("%s: irq low with the fatal bit enabled", what));

    // No descriptor fetch starts once the error response is in
    halt_cycle = env.mem.node_error_resp_cycles.size() ? env.mem.node_error_resp_cycles[0] : fatal_cycle;
    if (env.mem.last_ar_cycle.exists(fx_axi_mem::KindFetch) &&
        env.mem.last_ar_cycle[fx_axi_mem::KindFetch] > halt_cycle + 16)
      fx_report::error($sformatf("%s: descriptor fetch at cycle %0d, error response at %0d", what,
                                 env.mem.last_ar_cycle[fx_axi_mem::KindFetch], halt_cycle));

    // Writes of the failed command's tree, reported only, because dirty nodes
    // may still be written back after the halt
    foreach (env.mem.node_write_ids[i])
      foreach (tree_nodes[j])
        if (tree_nodes[j] == env.mem.node_write_ids[i])
          $display("%s: node %0d of tree %0d written at cycle %0d", what, tree_nodes[j], tree, env.mem.node_write_cycles[i]);

    // Posted after the halt: nothing is fetched, completed or written
    for (int r = 0; r < NumRings; r++) env.read_reg(fx_regs::ring(r, fx_regs::SqHead), heads[r]);
    done_at = env.completed();
    fetches = env.mem.reads_of_kind(fx_axi_mem::KindFetch);
    for (int k = fx_axi_mem::KindNodeRead; k <= fx_axi_mem::KindOther; k++)
      writes[fx_axi_mem::kind_e'(k)] = env.mem.writes_of(fx_axi_mem::kind_e'(k));
    foreach (env.trees_in_use[i]) if (env.trees_in_use[i] != tree) trees.push_back(env.trees_in_use[i]);
    traffic(80, 8'hff, trees);
    env.cycles(3000);
    for (int r = 0; r < NumRings; r++)
      env.expect_reg(fx_regs::ring(r, fx_regs::SqHead), heads[r], '1, $sformatf("%s: ring %0d SQ_HEAD after the halt", what, r));
    if (env.completed() != done_at)
      fx_report::error($sformatf("%s: %0d commands completed that were posted after the halt", what, env.completed() - done_at));
    if (env.mem.reads_of_kind(fx_axi_mem::KindFetch) != fetches)
      fx_report::error($sformatf("%s: %0d descriptor fetches after the halt", what,
                                 env.mem.reads_of_kind(fx_axi_mem::KindFetch) - fetches));
    for (int k = fx_axi_mem::KindNodeRead; k <= fx_axi_mem::KindOther; k++)
      if (env.mem.writes_of(fx_axi_mem::kind_e'(k)) != writes[fx_axi_mem::kind_e'(k)])
        fx_report::error($sformatf("%s: %0d writes of kind %s once the engine had settled after the halt", what,
                                   env.mem.writes_of(fx_axi_mem::kind_e'(k)) - writes[fx_axi_mem::kind_e'(k)],
                                   fx_axi_mem::kind_e'(k)));
  endtask

  // The failed command is left out of the replay, since the interface
  // specification does not give its completion
  function void drop_failed(int unsigned tree, string what);
    foreach (env.sb.pending[tree][i])
      $display("%s: the failed command completed with %s", what, fx_cmd::cpl_sprint(env.sb.pending[tree][i].cpl));
    if (env.sb.pending[tree].size() == 0) $display("%s: the failed command did not complete", what);
    env.sb.pending[tree].delete();
  endfunction
endclass

// Reset in mid-traffic of updates, scans or set operations, then the restore
class fx_test_reset_traffic extends fx_error_test;
  typedef enum int {ModeUpdate, ModeScan, ModeSet} mode_e;
  mode_e mode;
  int unsigned landed;
  int unsigned resets;
  longint unsigned restored_commands;

  function new(fx_env env, mode_e mode);
    super.new(env);
    this.mode = mode;
  endfunction

  // Trees 0 and 1 are unpinned and at minimum and full fill, so deletes
  // merge and inserts split. For updates tree 0 is larger than the node cache,
  // so its dirty nodes keep going back to memory. Trees 3 to 5 feed the scans
  // and set operations, whose outputs take many node writes.
  task build_trees();
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = mode == ModeUpdate ? 3 : 2;
    env.builder.root_children_max = env.builder.root_children_min;
    env.build(0, mode == ModeUpdate ? 4 : 3);
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;
    env.build(1, 3);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 3;
    env.build(2, 2);
    env.build(3, mode == ModeSet ? 3 : 2);
    env.build(4, mode == ModeSet ? 3 : 2);
    env.builder.keys = fx_tree_builder::KeysDense;
    env.build(5, 2);
    env.builder.keys = fx_tree_builder::KeysSparse;
  endtask

  // Fresh trees, a free stack of unused ids in the free-list region, and
  // the tree table, BUMP and STACK_DEPTH written as the restore procedure does
  task restore();
    int unsigned depth = $urandom_range(40);
    bit [31:0] bump;
    env.builder.reset_ids();
    env.builder.dense_ids = 1;
    build_trees();
    for (int unsigned i = 0; i < depth; i++) begin
      bit [31:0] id = env.builder.new_id();
      for (int b = 0; b < 4; b++) env.mem.write_byte(fx_layout::FreeListBase + 4 * i + b, id[8*b +: 8]);
    end
    env.hand_in_built();
    hand_in_pin(0, env.builder.images[0].root, env.builder.images[0].height, 0);
    hand_in_pin(1, env.builder.images[1].root, 3, 0);
    env.wait_idle();
    env.drv.write(fx_regs::StackDepth, depth);
    env.wait_idle();
    env.expect_reg(fx_regs::StackDepth, depth, '1, "STACK_DEPTH restored");
    env.read_reg(fx_regs::Bump, bump);
    env.expect_reg(fx_regs::Status, 0, 32'h18, "no write rejected and no tree fault during the restore");
    $display("restored: BUMP %0d, STACK_DEPTH %0d", bump, depth);
  endtask

  bit settling;

  function fx_cmd next_cmd(ref int unsigned outs[$]);
    int unsigned pick = $urandom_range(99);
    case (mode)
      ModeUpdate: begin
        if (pick < 60) return mixed(0, 25, 60);
        return mixed(1, 75, 15);
      end
      ModeScan: begin
        int unsigned t = $urandom_range(5);
        if (pick < 50) return random_scan(t);
        if (pick < 75) return mixed(t % 2, 50, 40);
        return env.lookup(t);
      end
      default: begin
        bit [7:0] ops[3] = '{OpUnion, OpIntersect, OpDifference};
        if (pick < 40 && outs.size() > (settling ? 30 : 0)) begin
          int unsigned out = outs.pop_front();
          return set_cmd(ops[$urandom_range(2)], 3 + $urandom_range(2), 3 + $urandom_range(2), out);
        end
        if (pick < 70) return mixed($urandom_range(1), 50, 40);
        return env.lookup(3 + $urandom_range(2));
      end
    endcase
  endfunction

  // Commands of the given kinds posted and without a completion write yet.
  // The agents are stopped, so completions written since wait in the memory model.
  function int unsigned in_flight(bit [7:0] opcodes[$]);
    int unsigned n = 0;
    foreach (env.agents[r]) begin
      fx_ring_agent agent = env.agents[r];
      longint unsigned written = agent.written + env.mem.cpl_writes[r].size();
      for (longint unsigned i = written - agent.consumed; i < agent.posted.size(); i++)
        foreach (opcodes[j]) if (agent.posted[i].desc.opcode == opcodes[j]) n++;
    end
    return n;
  endfunction

  task body();
    bit [7:0] kinds[$];
    fx_axi_mem::kind_e busy_kind;
    env.builder.dense_ids = 1;
    env.balance = 1;
    case (mode)
      ModeUpdate: begin
        kinds = '{OpInsert, OpDelete};
        busy_kind = fx_axi_mem::KindNodeWrite;
      end
      ModeScan: begin
        kinds = '{OpScan};
        busy_kind = fx_axi_mem::KindScanOut;
      end
      default: begin
        kinds = '{OpUnion, OpIntersect, OpDifference};
        busy_kind = fx_axi_mem::KindNodeWrite;
      end
    endcase
    build_trees();
    env.hand_in_built();
    hand_in_pin(0, env.builder.images[0].root, env.builder.images[0].height, 0);
    hand_in_pin(1, env.builder.images[1].root, 3, 0);
    env.enable_rings();

    for (int round = 0; round < 3; round++) begin
      int unsigned outs[$];
      int unsigned busy, window_ops, outstanding;
      longint unsigned waited = 0;
      for (int t = 20; t < 60; t++) begin
        outs.push_back(t);
        env.use_tree(t);
      end

      // Checked traffic, then the traffic the reset cuts
      settling = 1;
      repeat (300) post_any(next_cmd(outs));
      settle();
      settling = 0;
      repeat (mode == ModeUpdate ? 4000 : 1500) post_any(next_cmd(outs));
      env.cycles($urandom_range(2500, 300));

      // The software side stops at a busy moment, and the reset follows
      // within a few cycles if the engine is still busy then
      for (int tries = 0; tries < 50; tries++) begin
        waited = 0;
        while (!(env.mem.outstanding(busy_kind) != 0 && in_flight(kinds) != 0) && waited++ < 2000) env.cycles(1);
        env.stop_agents();
        env.cycles($urandom_range(3));
        if (env.mem.outstanding(busy_kind) != 0 && in_flight(kinds) != 0) break;
        foreach (env.agents[r]) begin
          automatic int rr = r;
          fork
            env.agents[rr].run();
          join_none
        end
        env.cycles($urandom_range(60));
      end
      busy = env.mem.outstanding(busy_kind);
      outstanding = env.mem.outstanding(fx_axi_mem::KindNodeRead) + env.mem.outstanding(fx_axi_mem::KindNodeWrite);
      window_ops = in_flight(kinds);
      if (busy != 0 && window_ops != 0) landed++;
      $display("round %0d: reset at cycle %0d with %0d %s transactions and %0d node transactions outstanding, %0d commands of the kind not completed, %0d completed before, %0d node writes so far",
               round, env.axi.cycle, busy, busy_kind.name(), outstanding, window_ops, env.completed(),
               env.mem.writes_of(fx_axi_mem::KindNodeWrite));

      reset_with_access(1, 1, $sformatf("round %0d, under traffic", round));
      resets++;
      forget_traffic();
      expect_reset_state($sformatf("after the reset of round %0d", round));

      // A reset alone, then one access alone
      env.cycles($urandom_range(20));
      reset_with_access(round % 2 == 0, round % 2 == 1, $sformatf("round %0d, idle", round));
      resets++;
      env.configure();
      env.enable_rings();

      // Every tree reads empty
      for (int t = 0; t < NumTrees; t++) begin
        env.agents[t % 8].push(env.lookup(t, OpMin));
        env.agents[(t + 3) % 8].push(env.lookup(t, OpSearch));
      end
      drain_within(200000);

      restore();
      env.check_trees();
      repeat (1500) post_any(next_cmd(outs));
      settle();
      restored_commands += 1500;
    end
    $display("%0d resets, %0d of them with the engine busy; node writes dropped %0d, scan writes dropped %0d, free-list reads %0d",
             resets, landed, env.mem.dropped[fx_axi_mem::KindNodeWrite], env.mem.dropped[fx_axi_mem::KindScanOut],
             env.mem.free_list_reads);
    if (landed == 0) fx_report::error("no reset landed while the engine was busy with the traffic under test");
    min_commands = 3 * 128 + restored_commands;
  endtask
endclass

// Fatal node read error in the modification of a DELETE: the sibling it
// borrows from or merges with was never read before
class fx_test_fatal_modify extends fx_error_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 100;
  endfunction

  task body();
    fx_tree_image img;
    fx_node leaf, left, right;
    bit [31:0] nodes[$];
    int unsigned trees[$] = '{9};
    longint unsigned deadline;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 3;
    env.build(9, 2);
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 4;
    env.build(10, 2);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.hand_in_built();
    env.int_enable = 32'h0001_0000;
    env.drv.write(fx_regs::IntEnable, env.int_enable);

    img = env.builder.images[10];
    leaf = img.levels[0][1 + $urandom_range(1)];
    foreach (img.levels[l, i]) nodes.push_back(img.levels[l][i].id);
    foreach (img.levels[0][i])
      if (img.levels[0][i] == leaf) begin
        left = img.levels[0][i - 1];
        right = img.levels[0][i + 1];
      end
    env.mem.add_error(env.mem.pool_base + 512 * left.id, env.mem.pool_base + 512 * left.id + 512, fx_axi_mem::KindNodeRead);
    env.mem.add_error(env.mem.pool_base + 512 * right.id, env.mem.pool_base + 512 * right.id + 512, fx_axi_mem::KindNodeRead);

    env.enable_rings();
    watch_irq();
    traffic(1500, 8'hfe, trees);
    env.cycles(400);
    env.agents[0].push(cmd(OpDelete, 10, leaf.keys[$urandom_range(leaf.keys.size() - 1)]));
    deadline = env.axi.cycle + 50000;
    while (!fatal_seen && env.axi.cycle < deadline) env.cycles(1);
    $display("DELETE in leaf %0d between siblings %0d and %0d: reads %0d, %0d and %0d, node read errors %0d",
             leaf.id, left.id, right.id, env.mem.reads_of(leaf.id), env.mem.reads_of(left.id),
             env.mem.reads_of(right.id), env.mem.node_error_ids.size());

    // The error must be the sibling read
    if (env.mem.node_error_ids.size() == 0 ||
        !(env.mem.node_error_ids[0] inside {left.id, right.id}))
      fx_report::error("the read error did not land on a sibling read of the DELETE");
    if (!fatal_seen) fx_report::error("no fatal interrupt after the sibling read error");
    check_halt(10, nodes, "sibling read error");
    env.stop_agents();
    drop_failed(10, "sibling read error");
    env.sb.replay();
  endtask
endclass

// Fatal node read error in the second pass of an INSERT: a node that an
// earlier read brought in is pushed out of the cache by misses in its set
// before pass two.
// With split set the leaf and the root are full, so the INSERT splits both,
// and only the leaf fails, on a read in pass two or in the modification.
class fx_test_fatal_second_pass extends fx_error_test;
  bit split;

  function new(fx_env env, bit split = 0);
    super.new(env);
    this.split = split;
    // Lookups of the other rings that finish before the halt vary with the
    // simulator's random streams (147 to 168 seen)
    min_commands = 80;
  endfunction

  task body();
    int unsigned attempts = 6;
    int unsigned hit_attempt = 0;
    bit [31:0] next_id = 32'h0002_0000;
    key_t keys[6];
    bit [31:0] paths[6][$];
    bit [31:0] nodes[6][$];
    env.int_enable = 32'h0001_0000;

    // One target tree a try, each with a pressure tree whose nodes share the
    // cache sets of the target's path
    env.builder.root_children_min = split ? NodeEntries : 3;
    env.builder.root_children_max = split ? NodeEntries : 5;
    if (split) env.builder.fill = fx_tree_builder::FillMax;
    for (int a = 0; a < attempts; a++) begin
      fx_tree_image img;
      fx_node leaf;
      env.build(a, 2);
      img = env.builder.images[a];
      do leaf = img.levels[0][$urandom_range(img.levels[0].size() - 1)];
      while ((leaf.keys.size() == NodeEntries) != split);
      do keys[a] = leaf.keys[0] + 1 + ({$urandom, $urandom} % (leaf.keys[leaf.keys.size() - 1] - leaf.keys[0]));
      while (env.model.trees[a].kv.exists(keys[a]));
      img.path_of(keys[a], paths[a]);
      foreach (img.levels[l, i]) nodes[a].push_back(img.levels[l][i].id);
    end
    env.hand_in_built();
    for (int a = 0; a < attempts; a++) begin
      bit [31:0] ids[$];
      bit [31:0] base = next_id;
      bit [5:0] sets[$];
      foreach (paths[a][p]) begin
        bit known = 0;
        foreach (sets[i]) if (sets[i] == paths[a][p][5:0]) known = 1;
        if (!known) sets.push_back(paths[a][p][5:0]);
      end
      ids.push_back(base + sets[0]);
      for (int k = 1; k <= 24 / sets.size(); k++)
        foreach (sets[i]) ids.push_back(base + 64 * k + sets[i]);
      next_id = base + 64 * 32;
      void'(build_at(32 + a, ids));
    end
    env.drv.write(fx_regs::Bump, next_id);
    for (int a = 0; a < attempts; a++) begin
      hand_in_pin(a, env.builder.images[a].root, 2, 0);
      hand_in_pin(32 + a, env.builder.images[32 + a].root, 2, 0);
    end
    env.drv.write(fx_regs::IntEnable, env.int_enable);
    env.enable_rings();
    watch_irq();

    for (int a = 0; a < attempts && !fatal_seen; a++) begin
      int unsigned pressure[$] = '{32 + a};
      env.mem.read_latency = 30 + 30 * a;
      env.mem.read_jitter = 10;
      if (split) begin
        env.mem.add_nth_error(paths[a][paths[a].size() - 1], 2);
      end else begin
        // The update engine takes over pass one's path when pass one began at
        // the root, and then reads no node above the leaf. A SEARCH of the
        // same key on a quiet engine first reads the path once and leaves the
        // leaf in the path cache, so pass one starts at the leaf and only pass
        // two reads the root again.
        env.agents[0].push(cmd(OpSearch, a, keys[a]));
        while (env.agents[0].busy()) env.cycles(1);
        env.mem.add_nth_error(paths[a][0], 2);
      end
      traffic(1200, 8'hfe, pressure, 0, OpSearch);
      // A pass one from the cached leaf reaches the halt sooner, so the
      // lookups of the other rings get longer to complete before it
      env.cycles(split ? 300 : 800);
      env.agents[0].push(cmd(OpInsert, a, keys[a]));
      while (!fatal_seen && env.agents[0].busy()) env.cycles(1);
      foreach (paths[a][p])
        $display("try %0d: node %0d on the path read %0d times", a, paths[a][p], env.mem.reads_of(paths[a][p]));
      $display("try %0d: read latency %0d, fatal %0b", a, env.mem.read_latency, fatal_seen);
      if (fatal_seen) begin
        hit_attempt = a;
        break;
      end
      env.mem.clear_errors();
      drain_within(400000);
    end

    if (!fatal_seen) begin
      fx_report::error($sformatf("no second-pass read missed the cache in %0d tries", attempts));
      return;
    end

    // The error must be the second read of a node on the INSERT's path
    begin
      bit on_path = 0;
      if (env.mem.node_error_ids.size() != 0)
        foreach (paths[hit_attempt][p])
          if (env.mem.node_error_ids[0] == paths[hit_attempt][p] && env.mem.node_error_nth[0] == 2) on_path = 1;
      if (!on_path) fx_report::error("the fatal error was not the second read of a node on the INSERT's path");
      else $display("second read of node %0d failed at cycle %0d", env.mem.node_error_ids[0], env.mem.node_error_cycles[0]);
    end
    for (int a = 0; a < attempts; a++) if (a != hit_attempt) forget_tree(a);
    check_halt(hit_attempt, nodes[hit_attempt], "second-pass read error");
    env.stop_agents();
    drop_failed(hit_attempt, "second-pass read error");
    env.sb.replay();
  endtask
endclass

// Trees that break the hand-in rules: every command on them gives up with
// MEM_ERROR and sets TREE_FAULT, and commands on other trees go on
class fx_test_tree_fault extends fx_error_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  // Keys strictly inside one leaf, so a lookup of them needs that leaf alone
  function key_t inner_key(fx_node leaf);
    return leaf.keys[$urandom_range(leaf.keys.size() - 2, 1)];
  endfunction

  function fx_cmd fault_cmd(int unsigned tree, fx_node leaf);
    int unsigned pick = $urandom_range(6);
    key_t key = inner_key(leaf);
    case (pick)
      0: return cmd(OpSearch, tree, key);
      1: return cmd(OpPred, tree, key);
      2: return cmd(OpSucc, tree, key);
      3: return cmd(OpCount, tree, leaf.keys[1], leaf.keys[leaf.keys.size() - 2]);
      4: return cmd(OpInsert, tree, key + 1);
      default: return cmd(OpDelete, tree, key);
    endcase
  endfunction

  task body();
    fx_tree_image y, z, w;
    fx_node z_inner, z_leaf, w_left, w_right;
    bit [4095:0] image_before[bit [31:0]];
    bit [31:0] status;
    int unsigned healthy[$] = '{40, 41};
    longint unsigned healthy_done, fault_done;

    env.build(40, 2);
    env.build(41, 3);
    env.build(42, 2);
    env.builder.root_children_min = 3;
    env.builder.root_children_max = 3;
    env.build(43, 3);
    env.build(44, 2);
    env.hand_in_built();
    y = env.builder.images[42];
    z = env.builder.images[43];
    w = env.builder.images[44];

    // Tree 45 gets the root of tree 42
    hand_in_pin(45, y.root, y.height, 1);

    // Tree 43: root entry 1 points at the first leaf below its child
    z_inner = z.levels[1][1];
    z_leaf = z_inner.children[0];
    begin
      fx_node root = z.levels[2][0];
      root.vals[1] = {root.vals[1][63:32], z_leaf.id};
      env.mem.write_block(env.mem.pool_base + 512 * root.id, fx_tree_builder::pack(root, 43), 16);
    end

    // Tree 44: root entries 0 and 1 swap their children
    w_left = w.levels[0][0];
    w_right = w.levels[0][1];
    begin
      fx_node root = w.levels[1][0];
      key_t left_value = root.vals[0];
      root.vals[0] = root.vals[1];
      root.vals[1] = left_value;
      env.mem.write_block(env.mem.pool_base + 512 * root.id, fx_tree_builder::pack(root, 44), 16);
    end
    env.sb.images[43] = null;
    env.sb.images[44] = null;
    forget_tree(43);
    forget_tree(44);
    env.sb.fault_trees[43] = 1;
    env.sb.fault_trees[44] = 1;
    env.sb.fault_trees[45] = 1;
    foreach (y.levels[l, i]) image_before[y.levels[l][i].id] = env.mem.read_block(env.mem.pool_base + 512 * y.levels[l][i].id, 16);
    foreach (z.levels[l, i]) image_before[z.levels[l][i].id] = env.mem.read_block(env.mem.pool_base + 512 * z.levels[l][i].id, 16);
    foreach (w.levels[l, i]) image_before[w.levels[l][i].id] = env.mem.read_block(env.mem.pool_base + 512 * w.levels[l][i].id, 16);

    // Healthy traffic alone sets nothing
    env.enable_rings();
    repeat (300) post_any(mixed(healthy[$urandom_range(1)], 30, 20), 8'hf0);
    settle();
    env.expect_reg(fx_regs::Status, 1, 32'h1f, "STATUS after healthy traffic");

    // Faulty trees from rings 0 to 3, healthy ones from 4 to 7
    repeat (1200) post_any(mixed(healthy[$urandom_range(1)], 30, 20), 8'hf0);
    repeat (60) begin
      fx_cmd c;
      case ($urandom_range(3))
        0: c = fault_cmd(43, z_inner.children[$urandom_range(z_inner.children.size() - 1)]);
        1: c = fault_cmd(44, $urandom_range(1) ? w_left : w_right);
        default: begin
          bit [7:0] ops[8] = '{OpSearch, OpPred, OpSucc, OpMin, OpMax, OpCount, OpInsert, OpDelete};
          c = cmd(ops[$urandom_range(7)], 45, env.pick_key(42), '1);
        end
      endcase
      post_any(c, 8'h0f);
    end
    repeat (300) post_any(env.lookup(42), 8'hf0);
    drain_within(200000);
    env.refresh_keys();
    healthy_done = 0;
    fault_done = 0;
    foreach (env.agents[r])
      foreach (env.agents[r].done_list[i]) begin
        if (env.agents[r].done_list[i].desc.tree_a inside {43, 44, 45}) fault_done++;
        else healthy_done++;
      end
    $display("%0d commands on faulty trees and %0d on healthy ones completed", fault_done, healthy_done);

    // The sticky bit and its clearing
    env.read_reg(fx_regs::Status, status);
    if (!status[4]) fx_report::error($sformatf("STATUS.TREE_FAULT not set (STATUS 0x%08h)", status));
    if (status[3]) fx_report::error("REG_REJECT set by faulty trees");
    env.drv.write(fx_regs::Status, 32'h0);
    env.expect_reg(fx_regs::Status, 32'h10, 32'h10, "TREE_FAULT kept by a write of 0");
    env.drv.write(fx_regs::Status, 32'h10);
    env.expect_reg(fx_regs::Status, 32'h0, 32'h10, "TREE_FAULT cleared by writing 1");
    post_any(cmd(OpSearch, 45, env.pick_key(42)), 8'h01);
    drain_within(200000);
    env.expect_reg(fx_regs::Status, 32'h10, 32'h10, "TREE_FAULT set again");
    env.drv.write(fx_regs::Status, 32'h10);
    env.expect_reg(fx_regs::Status, 32'h1, 32'h1f, "STATUS after clearing TREE_FAULT");

    // No node of the faulty trees was written
    env.check_trees();
    foreach (image_before[id])
      if (env.mem.read_block(env.mem.pool_base + 512 * id, 16) != image_before[id])
        fx_report::error($sformatf("node %0d of a faulty tree or of tree 42 was written", id));
  endtask
endclass

// Read errors on input leaves of long set operations: MEM_ERROR, no tree
// changes and the pool stays balanced
class fx_test_set_error extends fx_error_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 21;
  endfunction

  task body();
    bit [7:0] ops[3] = '{OpUnion, OpIntersect, OpDifference};
    fx_cmd cases[$];
    int unsigned next_tree = 0;
    longint unsigned errors_before;
    env.builder.dense_ids = 1;
    env.balance = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 2;
    env.builder.root_children_max = 2;

    // One input pair and output per case; the failing leaf is the first, a
    // middle one or the last leaf of tree_a
    foreach (ops[o])
      for (int point = 0; point < 3; point++) begin
        int unsigned a = next_tree++, b = a, out;
        fx_tree_image img;
        fx_node bad;
        env.build(a, 3);
        if (ops[o] != OpIntersect) begin
          b = next_tree++;
          env.build(b, ($urandom_range(1) ? 3 : 2));
        end
        out = next_tree++;
        env.build(out, 0);
        img = env.builder.images[a];
        case (point)
          0: bad = img.levels[0][0];
          1: bad = img.levels[0][img.levels[0].size() / 2];
          default: bad = img.levels[0][img.levels[0].size() - 1];
        endcase
        node_error(bad);
        cases.push_back(set_cmd(ops[o], a, b, out));
      end

    // Healthy set operations beside them
    env.builder.fill = fx_tree_builder::FillRandom;
    for (int i = 0; i < 3; i++) begin
      int unsigned a = next_tree++, b = next_tree++, out = next_tree++;
      env.build(a, 2);
      env.build(b, 2);
      env.build(out, 0);
      cases.push_back(set_cmd(ops[i], a, b, out));
    end
    env.hand_in_built();
    env.enable_rings();
    foreach (cases[i]) env.agents[i % NumRings].push(cases[i]);
    drain_within(1000000);
    env.expect_reg(fx_regs::Status, 1, 32'h3, "STATUS after set operations that failed in their first pass");
    $display("%0d set operations, %0d expected MEM_ERROR, %0d node read errors answered", cases.size(),
             env.sb.mem_errors_expected, env.mem.err_responses[fx_axi_mem::KindNodeRead]);
    if (env.sb.mem_errors_expected != 9) fx_report::error("not every failing set operation was predicted to fail");
    errors_before = env.sb.mem_errors_expected;

    // Balance with the errors gone, then the same operations into fresh outputs
    env.mem.clear_errors();
    env.sb.bad_nodes.delete();
    env.refresh_keys();
    env.check_trees();
    for (int i = 0; i < 9; i++) begin
      fx_cmd c = set_cmd(cases[i].desc.opcode, cases[i].desc.tree_a, cases[i].desc.tree_b, next_tree++);
      env.agents[i % NumRings].push(c);
    end
    settle();
    if (env.sb.mem_errors_expected != errors_before) fx_report::error("a set operation failed with no error injected");
  endtask
endclass

// Read errors on leaves that a scan or intersection reads ahead but never
// looks at must not fail it
class fx_test_prefetch_error extends fx_error_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 50;
  endfunction

  task body();
    fx_tree_image p, a;
    int unsigned must_before;
    env.builder.root_children_min = 6;
    env.builder.root_children_max = 6;
    env.build(0, 2);
    env.build(1, 2);
    env.build(2, 0);
    env.build(3, 0);
    env.build(4, 0);
    env.build(5, 0);
    env.hand_in_built();
    p = env.builder.images[0];
    a = env.builder.images[1];
    env.enable_rings();

    // Tree 2 holds keys of tree 1's first two leaves only
    foreach (a.levels[0][l]) if (l < 2)
      foreach (a.levels[0][l].keys[k]) if (k % 2 == 0 || l == 1) env.agents[k % 8].push(cmd(OpInsert, 2, a.levels[0][l].keys[k]));
    settle();

    // Leaves past the third of tree 0 and past the second of tree 1 fail
    for (int l = 3; l < p.levels[0].size(); l++) node_error(p.levels[0][l]);
    for (int l = 2; l < a.levels[0].size(); l++) node_error(a.levels[0][l]);

    // Scans that end in leaf 2: at its last key, which makes the scan look
    // at leaf 3, below its last key, or by max_count, which do not
    for (int i = 0; i < 24; i++) begin
      fx_node leaf = p.levels[0][$urandom_range(2)];
      fx_node last = p.levels[0][2];
      key_t lo = leaf.keys[$urandom_range(leaf.keys.size() - 1)];
      key_t end_key = last.keys[last.keys.size() - 1];
      key_t below = last.keys[last.keys.size() - 2];
      key_t keys[$];
      case (i % 4)
        0: post_any(scan_cmd(0, lo, end_key, 600));
        1: post_any(scan_cmd(0, lo, below + {$urandom, $urandom} % (end_key - below), 600));
        default: begin
          env.model.trees[0].range(lo, end_key, 600, keys);
          post_any(scan_cmd(0, lo, '1, $urandom_range(keys.size(), 1)));
        end
      endcase
    end

    // Intersections and a difference that end with tree 2
    post_any(set_cmd(OpIntersect, 1, 2, 3));
    post_any(set_cmd(OpIntersect, 2, 1, 4));
    post_any(set_cmd(OpDifference, 2, 1, 5));
    drain_within(400000);
    must_before = env.sb.mem_errors_expected;
    $display("%0d commands were to fail by the rule of the interface specification", must_before);
    if (must_before != 6) fx_report::error($sformatf("%0d scans predicted to fail, 6 end at the last key of leaf 2", must_before));
    for (int l = 3; l < p.levels[0].size(); l++)
      $display("leaf %0d (node %0d) of tree 0 read %0d times", l, p.levels[0][l].id, env.mem.reads_of(p.levels[0][l].id));
    for (int l = 2; l < a.levels[0].size(); l++)
      $display("leaf %0d (node %0d) of tree 1 read %0d times", l, a.levels[0][l].id, env.mem.reads_of(a.levels[0][l].id));

    // Scans that do reach a failing leaf, to show the errors are live
    for (int i = 0; i < 6; i++) begin
      fx_node leaf = p.levels[0][3 + $urandom_range(p.levels[0].size() - 4)];
      post_any(scan_cmd(0, p.levels[0][2].keys[0], leaf.keys[0], 600));
    end
    drain_within(400000);
    $display("%0d node read errors answered, %0d scans expected to fail", env.mem.err_responses[fx_axi_mem::KindNodeRead],
             env.sb.mem_errors_expected);
    if (env.sb.mem_errors_expected != must_before + 6) fx_report::error("the scans into failing leaves were not predicted to fail");
    env.mem.clear_errors();
    env.sb.bad_nodes.delete();
    env.refresh_keys();
    env.check_trees();
  endtask
endclass

// Read errors on the second read of an input leaf, which a set operation on
// inputs larger than the node cache makes in its second pass. After output
// nodes were written the engine halts and keeps the nodes it took, which the
// recovery procedure of the interface specification hands back.
class fx_test_set_error_build extends fx_error_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 6;
  endfunction

  // Ids below BUMP that no tree reaches and that are not on the free stack
  task kept_nodes(ref bit [31:0] kept[$], output bit [31:0] depth_out);
    bit [31:0] bump, depth, root, info;
    bit reached[bit [31:0]];
    bit on_stack[bit [31:0]];
    env.read_reg(fx_regs::Bump, bump);
    env.read_reg(fx_regs::StackDepth, depth);
    for (int t = 0; t < NumTrees; t++) begin
      bit [31:0] level_ids[$];
      env.drv.write(fx_regs::TreeSel, t);
      env.read_reg(fx_regs::TreeRoot, root);
      env.read_reg(fx_regs::TreeInfo, info);
      if (info[3:0] == 0) continue;
      level_ids.push_back(root);
      for (int level = info[3:0] - 1; level >= 0; level--) begin
        bit [31:0] below[$];
        foreach (level_ids[i]) begin
          fx_node_t n = env.mem.read_block(fx_layout::PoolBase + 512 * level_ids[i], 16);
          reached[level_ids[i]] = 1;
          if (level > 0)
            for (int e = 0; e < n.header.fill && e < NodeEntries; e++) begin
              fx_child_t child = n.entries[e].value;
              below.push_back(child.id);
            end
        end
        level_ids = below;
      end
    end
    for (longint unsigned i = 0; i < depth; i++) begin
      bit [31:0] id;
      for (int b = 0; b < 4; b++) id[8*b +: 8] = env.mem.read_byte(fx_layout::FreeListBase + 4 * i + b);
      on_stack[id] = 1;
    end
    kept.delete();
    for (bit [31:0] id = 0; id < bump; id++) if (!reached.exists(id) && !on_stack.exists(id)) kept.push_back(id);
    depth_out = depth;
  endtask

  task flush();
    bit [31:0] ctrl, status;
    env.wait_idle();
    env.read_reg(fx_regs::Ctrl, ctrl);
    env.drv.write(fx_regs::Ctrl, ctrl | 2);
    do begin
      env.read_reg(fx_regs::Status, status);
      env.read_reg(fx_regs::Ctrl, ctrl);
    end while (status[2] || ctrl[1] || !status[0]);
  endtask

  // The recovery procedure: save, reset, write back, kept ids after the stack
  task recover(bit [31:0] kept[$], bit [31:0] depth);
    bit [31:0] roots[NumTrees], infos[NumTrees], bump;
    for (int t = 0; t < NumTrees; t++) begin
      env.drv.write(fx_regs::TreeSel, t);
      env.read_reg(fx_regs::TreeRoot, roots[t]);
      env.read_reg(fx_regs::TreeInfo, infos[t]);
    end
    env.read_reg(fx_regs::Bump, bump);
    env.stop_agents();
    env.reset();
    env.configure();
    env.drv.write(fx_regs::IntEnable, env.int_enable);
    for (int t = 0; t < NumTrees; t++) begin
      env.drv.write(fx_regs::TreeSel, t);
      env.drv.write(fx_regs::TreeRoot, roots[t]);
      env.drv.write(fx_regs::TreeInfo, infos[t] & 32'h10f);
      env.wait_idle();
      env.drv.write(fx_regs::TreeCmd, 1);
    end
    foreach (kept[i])
      for (int b = 0; b < 4; b++) env.mem.write_byte(fx_layout::FreeListBase + 4 * (depth + i) + b, kept[i][8*b +: 8]);
    env.wait_idle();
    env.drv.write(fx_regs::Bump, bump);
    env.wait_idle();
    env.drv.write(fx_regs::StackDepth, depth + kept.size());
    env.wait_idle();
    env.expect_reg(fx_regs::StackDepth, depth + kept.size(), '1, "STACK_DEPTH with the kept nodes");
    foreach (env.model.csn[t]) env.model.csn[t] = 0;
    foreach (env.agents[r]) begin
      env.agents[r].to_post.delete();
      env.agents[r].posted.delete();
    end
    env.enable_rings();
  endtask

  task body();
    bit [7:0] ops[3] = '{OpUnion, OpIntersect, OpDifference};
    int unsigned halts = 0, second_pass = 0;
    env.builder.dense_ids = 1;
    env.balance = 1;
    env.int_enable = 32'h0001_0000;
    env.drv.write(fx_regs::IntEnable, env.int_enable);
    foreach (ops[o]) begin
      int unsigned a = 3 * o, b = a, out = 3 * o + 2;
      fx_tree_image img;
      fx_node leaf;
      fx_cmd c;
      longint unsigned writes_at_start, writes_before_error = 0;
      bit [31:0] status, cause, kept[$], depth;
      key_t result[$];

      env.builder.fill = fx_tree_builder::FillMin;
      env.builder.root_children_min = 3;
      env.builder.root_children_max = 3;
      env.build(a, 4);
      env.builder.fill = fx_tree_builder::FillRandom;
      env.builder.root_children_min = 2;
      env.builder.root_children_max = 3;
      if (ops[o] != OpIntersect) begin
        b = a + 1;
        env.build(b, 3);
      end
      env.build(out, 0);
      env.hand_in_built();
      if (!env.rings_started) env.enable_rings();
      img = env.builder.images[a];
      leaf = img.levels[0][img.levels[0].size() / 2];
      env.mem.clear_errors();
      env.mem.node_error_ids.delete();
      env.mem.node_error_cycles.delete();
      env.mem.add_nth_error(leaf.id, 2);
      writes_at_start = env.mem.node_write_ids.size();
      watch_irq();

      c = set_cmd(ops[o], a, b, out);
      env.agents[o].push(c);
      env.wait_agents(2000000);
      env.cycles(200);
      env.mem.clear_errors();
      for (int i = writes_at_start; i < env.mem.node_write_ids.size(); i++)
        if (env.mem.node_error_cycles.size() != 0 && env.mem.node_write_cycles[i] < env.mem.node_error_cycles[0])
          writes_before_error++;
      $display("%s: leaf %0d read %0d times, %0d output node writes before the error, fatal %0b, completion %s",
               c.desc.opcode == OpUnion ? "UNION" : c.desc.opcode == OpIntersect ? "INTERSECT" : "DIFFERENCE",
               leaf.id, env.mem.reads_of(leaf.id), writes_before_error, fatal_seen, fx_cmd::cpl_sprint(c.cpl));
      if (env.mem.reads_of(leaf.id) < 2) begin
        fx_report::error("the failing leaf was never read a second time");
        continue;
      end
      env.sb.bad_nodes[leaf.id] = 1;
      env.sb.replay();
      env.sb.bad_nodes.delete();
      if (writes_before_error != 0) second_pass++;

      // Output empty either way
      env.drv.write(fx_regs::TreeSel, out);
      env.expect_reg(fx_regs::TreeRoot, NodeNone, '1, "root of the output after the error");
      env.expect_reg(fx_regs::TreeInfo, 0, 32'hf, "height of the output after the error");
      env.read_reg(fx_regs::Status, status);
      env.read_reg(fx_regs::FatalCause, cause);
      if (writes_before_error == 0) begin
        if (status[1]) fx_report::error("fatal halt for an error before any output node was written");
        env.refresh_keys();
        env.check_trees();
      end else begin
        longint unsigned bound = fx_ref_model::max_nodes(env.model.trees[a].size() + env.model.trees[b].size());
        int unsigned headless = 0;
        halts++;
        if (!status[1] || cause != 32'h4 || !fatal_seen)
          fx_report::error($sformatf("no fatal halt after output nodes were written (STATUS 0x%0h FATAL_CAUSE 0x%0h)", status, cause));
        flush();
        kept_nodes(kept, depth);
        foreach (kept[i]) begin
          fx_node_t n = env.mem.read_block(fx_layout::PoolBase + 512 * kept[i], 16);
          if (n.header.tree != out) headless++;
        end
        $display("halt: %0d nodes kept, %0d without the output's tree id, STACK_DEPTH %0d", kept.size(), headless, depth);
        if (kept.size() == 0 || kept.size() > bound)
          fx_report::error($sformatf("%0d nodes kept after the halt, expected 1 to %0d", kept.size(), bound));
        if (headless > MaxHeight)
          fx_report::error($sformatf("%0d kept nodes lack the output's tree id", headless));
        recover(kept, depth);
        env.refresh_keys();
        env.check_trees();
      end

      // The same operation without errors
      env.agents[o].push(set_cmd(ops[o], a, b, 10 + o));
      settle();
    end
    $display("%0d errors in a second pass after output nodes were written, %0d halts", second_pass, halts);
    if (second_pass == 0) fx_report::error("no read error reached a second pass after output nodes were written");
  endtask
endclass
