// Tests, chosen by +TEST=<name>

class fx_test;
  fx_env env;
  longint unsigned min_commands = 1;

  function new(fx_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  // Traffic: n lookups spread over the rings of mask and the given trees
  task traffic(int unsigned n, bit [7:0] mask, int unsigned trees[$], int unsigned chain_pct = 0,
               bit [7:0] opcode = 0);
    int unsigned rings[$];
    for (int r = 0; r < NumRings; r++) if (mask[r]) rings.push_back(r);
    repeat (n) begin
      int unsigned ring = rings[$urandom_range(rings.size() - 1)];
      int unsigned tree = trees[$urandom_range(trees.size() - 1)];
      fx_cmd c = env.lookup(tree, opcode);
      if ($urandom_range(99) < chain_pct) chain(c);
      env.agents[ring].push(c);
    end
  endtask

  // Random result register use: write one, compose from up to four
  function void chain(fx_cmd c);
    if ($urandom_range(1)) begin
      c.desc.flags.result_write = 1;
      c.desc.flags.result_index = $urandom_range(3);
    end
    for (int i = 0; i < 4; i++)
      if ($urandom_range(2) == 0) begin
        int unsigned w = $urandom_range(64, 1);
        c.desc.compose[i].enable = 1;
        c.desc.compose[i].src_index = $urandom_range(3);
        c.desc.compose[i].value_half = $urandom_range(1);
        c.desc.compose[i].width = w;
        c.desc.compose[i].src_offset = $urandom_range(64 - w);
        c.desc.compose[i].dst_offset = $urandom_range(64 - w);
        c.desc.compose[i].reserved = $urandom;
      end
  endfunction

  // One command of any kind with the given fields, junk elsewhere
  function fx_cmd cmd(bit [7:0] opcode, int unsigned tree, key_t key, key_t upper = '1);
    fx_cmd c = env.lookup(tree, opcode);
    c.desc.key = key;
    c.desc.upper_key = upper;
    return c;
  endfunction

  // SCAN into a fresh guarded buffer. The buffer holds at most 600 pairs, so
  // a larger max_count goes with a range that cannot hold more.
  function fx_cmd scan_cmd(int unsigned tree, key_t lo, key_t hi, bit [31:0] max_count);
    fx_cmd c = cmd(OpScan, tree, lo, hi);
    c.scan_span = 16 * ((max_count < 600) ? max_count : 600);
    c.desc.max_count = max_count;
    c.desc.out_addr = env.scan_buffer(c.scan_span);
    return c;
  endfunction

  function fx_cmd set_cmd(bit [7:0] opcode, int unsigned tree_a, int unsigned tree_b,
                          int unsigned tree_out);
    fx_cmd c = cmd(opcode, tree_a, {$urandom, $urandom});
    c.desc.tree_b = tree_b;
    c.desc.tree_out = tree_out;
    env.use_tree(tree_out);
    return c;
  endfunction

  // A scan of a random range and size, bounded as scan_cmd needs
  function fx_cmd random_scan(int unsigned tree);
    key_t lo = env.pick_key(tree);
    key_t hi;
    bit [31:0] max_count;
    case ($urandom_range(5))
      0: max_count = 0;
      1: max_count = 1;
      2: max_count = $urandom_range(32, 2);
      3: max_count = $urandom_range(600, 33);
      default: max_count = $urandom_range(1) ? 32'hffff_ffff : 600;
    endcase
    case ($urandom_range(4))
      0: hi = '1;
      1: hi = env.pick_key(tree);
      2: hi = lo;
      default: hi = lo + $urandom_range(400);
    endcase
    if ($urandom_range(9) == 0) lo = 0;
    if (max_count > 600 && (hi < lo || hi - lo > 400)) hi = lo + $urandom_range(400);
    return scan_cmd(tree, lo, hi, max_count);
  endfunction

  task run();
    body();
    env.finish(min_commands);
  endtask
endclass

// A few SEARCHes on a small tree
class fx_test_smoke extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 24;
  endfunction

  task body();
    env.builder.root_children_max = 3;
    env.build(5, 2);
    env.hand_in_built();
    env.enable_rings(8'h01);
    for (int i = 0; i < 24; i++) begin
      fx_cmd c = env.lookup(5, OpSearch);
      if (i % 3 == 2) c.desc.key = {$urandom, $urandom};
      env.agents[0].push(c);
    end
    env.drain();
    env.check_trees();
  endtask
endclass

// Random lookups over many tree shapes, every ring, random backpressure
class fx_test_lookup_random extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 16000;
  endfunction

  task body();
    int unsigned trees[$];
    int unsigned phases = 16;
    int unsigned per_phase = 1000;
    void'($value$plusargs("PHASES=%d", phases));
    void'($value$plusargs("PER_PHASE=%d", per_phase));
    min_commands = phases * per_phase;

    for (int t = 0; t < 14; t++) begin
      int unsigned tree = (t * 37 + 3) % 61;
      int unsigned height = (t < 2) ? t : $urandom_range(4, 1);
      env.builder.fill = fx_tree_builder::fill_e'($urandom_range(2));
      env.builder.keys = fx_tree_builder::keys_e'($urandom_range(2));
      env.builder.root_children_max = (height >= 4) ? 2 : $urandom_range(30, 2);
      env.build(tree, height);
      trees.push_back(tree);
      $display("tree %0d: height %0d, %0d nodes, %0d keys", tree, height,
               env.builder.images[tree].node_count, env.model.trees[tree].size());
    end
    // One tree of height 5 at minimum fill
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.keys = fx_tree_builder::KeysSparse;
    env.builder.root_children_max = 2;
    env.build(62, 5);
    trees.push_back(62);
    $display("tree 62: height 5, %0d nodes, %0d keys", env.builder.images[62].node_count,
             env.model.trees[62].size());
    env.hand_in_built();
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = (r == 7) ? 12 : $urandom_range(8, 1);
      env.agents[r].cq_log = (r == 6) ? 12 : $urandom_range(8, 1);
      env.agents[r].max_batch = $urandom_range(20, 1);
      env.agents[r].post_gap_max = $urandom_range(6);
      env.agents[r].release_batch = $urandom_range(8, 1);
      env.agents[r].sq_base += 64 * $urandom_range(63);
      env.agents[r].cq_base += 32 * $urandom_range(127);
    end
    env.enable_rings();

    for (int phase = 0; phase < phases; phase++) begin
      int unsigned pct = (phase % 3 == 0) ? 100 : $urandom_range(100, 30);
      env.mem.set_backpressure(pct);
      env.mem.interleave = $urandom_range(1);
      env.mem.read_latency = $urandom_range(20, 2);
      env.mem.read_jitter = $urandom_range(1) ? $urandom_range(40) : 0;
      env.drv.gap_pct = $urandom_range(1) ? 0 : 30;
      traffic(per_phase, $urandom_range(255, 1), trees, 15);
      env.drain();
      $display("phase %0d: backpressure %0d%%, %0d commands done", phase, pct, env.completed());
      env.check_trees();
    end
  endtask
endclass

// Neighbours and counts at the edges of the key space
class fx_test_edges extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 300;
  endfunction

  task post(int unsigned ring, int unsigned tree, bit [7:0] op, key_t key, key_t upper = 0);
    fx_cmd c = new();
    c.desc.opcode = op;
    c.desc.tree_a = tree;
    c.desc.key = key;
    c.desc.upper_key = upper;
    c.desc.tag = $urandom;
    env.agents[ring].push(c);
  endtask

  task body();
    int unsigned trees[4] = '{1, 2, 3, 4};
    env.builder.root_children_max = 3;
    env.builder.keys = fx_tree_builder::KeysEdges;
    env.build(1, 2);
    env.build(2, 1);
    env.builder.keys = fx_tree_builder::KeysDense;
    env.build(3, 3);
    env.builder.keys = fx_tree_builder::KeysSparse;
    env.build(4, 2);
    env.hand_in_built();
    env.enable_rings(8'h0f);

    foreach (trees[i]) begin
      int unsigned t = trees[i];
      key_t lo = env.key_list[t][0];
      key_t hi = env.key_list[t][$];
      key_t points[$] = '{64'h0, 64'h1, '1, 64'hffff_ffff_ffff_fffe, lo, hi, lo - 1, lo + 1,
                          hi - 1, hi + 1, 64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff};
      int unsigned ring = i;
      foreach (points[p]) begin
        post(ring, t, OpSearch, points[p]);
        post(ring, t, OpPred, points[p]);
        post(ring, t, OpSucc, points[p]);
        post(ring, t, OpCount, points[p], points[p]);
        post(ring, t, OpCount, 0, points[p]);
        post(ring, t, OpCount, points[p], '1);
        post(ring, t, OpCount, points[p] + 1, points[p]);
      end
      post(ring, t, OpMin, 0);
      post(ring, t, OpMax, 0);
      post(ring, t, OpCount, 0, '1);
      post(ring, t, OpCount, '1, 0);
      post(ring, t, OpCount, lo, hi);
      post(ring, t, OpCount, lo + 1, hi - 1);
    end
    env.drain();
    env.check_trees();
  endtask
endclass

// Empty trees, single-leaf trees and trees never handed in
class fx_test_empty_single extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 400;
  endfunction

  task body();
    int unsigned trees[$] = '{0, 7, 8, 9, 63, 40};
    env.build(0, 0);
    env.builder.root_leaf_fill = 1;
    env.build(7, 1);
    env.builder.root_leaf_fill = 30;
    env.build(8, 1);
    env.builder.root_leaf_fill = 2;
    env.builder.keys = fx_tree_builder::KeysEdges;
    env.build(9, 1);
    env.builder.root_leaf_fill = 0;
    env.builder.keys = fx_tree_builder::KeysSparse;
    env.build(63, 1);
    env.hand_in_built();

    // Tree 40 was never handed in and reads empty
    env.tree_used[40] = 1;
    env.trees_in_use.push_back(40);
    env.enable_rings(8'hff);
    traffic(400, 8'hff, trees);
    env.drain();
    env.check_trees();
  endtask
endclass

// Keys composed from earlier results, with the wait on an owed register
class fx_test_chained extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1200;
  endfunction

  // MIN, then SUCC after SUCC each taking the key of the one before
  task walk(int unsigned ring, int unsigned tree, int unsigned steps, int unsigned reg_index);
    fx_cmd c = env.lookup(tree, OpMin);
    c.desc.flags.result_write = 1;
    c.desc.flags.result_index = reg_index;
    env.agents[ring].push(c);
    repeat (steps) begin
      c = env.lookup(tree, $urandom_range(3) ? OpSucc : OpSearch);
      c.desc.flags.result_write = 1;
      c.desc.flags.result_index = reg_index;
      c.desc.compose[$urandom_range(3)] = '{enable: 1, src_index: reg_index, value_half: 0,
                                            src_offset: 0, dst_offset: 0, width: 64, reserved: 0};
      env.agents[ring].push(c);
    end
  endtask

  task body();
    int unsigned trees[$] = '{11, 12, 13};
    env.builder.keys = fx_tree_builder::KeysDense;
    env.builder.root_children_max = 3;
    env.build(11, 2);
    env.build(12, 3);
    env.builder.keys = fx_tree_builder::KeysSparse;
    env.build(13, 2);
    env.hand_in_built();
    env.enable_rings(8'hff);

    for (int r = 0; r < 4; r++) walk(r, trees[r % 3], 60, r);
    for (int r = 4; r < 8; r++) traffic(150, 1 << r, trees, 100);
    env.drain();
    for (int r = 0; r < 8; r++) walk(r, trees[r % 3], 20, $urandom_range(3));
    traffic(400, 8'hff, trees, 60);
    env.drain();
    env.check_trees();
  endtask
endclass

// Unknown and unbuilt opcodes, bad tree ids and bad composition fields
class fx_test_invalid extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 900;
  endfunction

  task body();
    int unsigned trees[$] = '{21, 22};
    env.builder.root_children_max = 3;
    env.build(21, 2);
    env.build(22, 1);
    env.hand_in_built();
    env.enable_rings(8'hff);

    repeat (900) begin
      fx_cmd c = env.lookup(trees[$urandom_range(1)]);
      case ($urandom_range(7))
        0: c.desc.opcode = $urandom_range(1) ? 8'h00 : $urandom_range(255, 13);
        1: begin
          // Opcodes not in the build, or else a set operation naming its output as an input
          bit [7:0] unbuilt[$];
          for (int op = 1; op <= 12; op++) if (!fx_ref_model::engine_present(op)) unbuilt.push_back(op);
          if (unbuilt.size() != 0) begin
            c.desc.opcode = unbuilt[$urandom_range(unbuilt.size() - 1)];
          end else begin
            bit [7:0] set_ops[3] = '{OpUnion, OpIntersect, OpDifference};
            c.desc.opcode = set_ops[$urandom_range(2)];
            c.desc.tree_b = $urandom_range(NumTrees - 1);
            c.desc.tree_out = $urandom_range(1) ? c.desc.tree_a : c.desc.tree_b;
          end
        end
        2: begin
          c.desc.tree_a = $urandom_range(255, 64);
          if ($urandom_range(1)) c.desc.opcode = $urandom_range(12, 1);
        end
        3: begin
          int i = $urandom_range(3);
          int unsigned w = $urandom_range(3) ? $urandom_range(64, 1) : ($urandom_range(1) ? 0 : $urandom_range(127, 65));
          c.desc.compose[i].enable = 1;
          c.desc.compose[i].src_index = $urandom_range(3);
          c.desc.compose[i].width = w;
          c.desc.compose[i].src_offset = $urandom_range(63);
          c.desc.compose[i].dst_offset = $urandom_range(63);
        end
        4: begin
          // Disabled fields with junk in every other bit
          for (int i = 0; i < 4; i++) begin
            c.desc.compose[i] = $urandom;
            c.desc.compose[i].enable = 0;
          end
        end
        default: chain(c);
      endcase
      if ($urandom_range(1)) begin
        c.desc.flags.result_write = 1;
        c.desc.flags.result_index = $urandom_range(3);
      end
      env.agents[$urandom_range(7)].push(c);
    end
    env.drain();
    env.check_trees();
  endtask
endclass

// One ring held with a full completion ring stalls only itself
class fx_test_cq_full extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1300;
  endfunction

  task body();
    int unsigned trees[$] = '{30};
    bit [31:0] data;
    env.builder.root_children_max = 4;
    env.build(30, 3);
    env.hand_in_built();
    env.agents[0].cq_log = 3;
    env.agents[0].sq_log = 6;
    env.agents[0].hold_cq = 1;
    env.enable_rings(8'hff);

    traffic(40, 8'h01, trees);
    traffic(1260, 8'hfe, trees);
    for (int r = 1; r < 8; r++)
      while (env.agents[r].busy()) env.cycles(10);
    env.cycles(500);
    if (env.agents[0].written != 8)
      fx_report::error($sformatf("held ring 0 wrote %0d completions into its 8 entries", env.agents[0].written));
    env.read_reg(fx_regs::ring(0, fx_regs::CqTail), data);
    $display("ring 0 held: %0d completions written, CQ_TAIL %0d, others done %0d", env.agents[0].written,
             data, env.completed());

    env.read_reg(fx_regs::Status, data);
    $display("STATUS 0x%08h while ring 0 is held", data);
    env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), data);
    $display("ring 0 RING_STATUS 0x%08h while held", data);

    env.agents[0].hold_cq = 0;
    env.drain();
    env.check_trees();
  endtask
endclass

// Two rings blocked with full completion rings and many posted descriptors
class fx_test_two_blocked extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 440;
  endfunction

  task body();
    int unsigned trees[$] = '{31};
    longint unsigned start;
    env.builder.root_children_max = 4;
    env.build(31, 2);
    env.hand_in_built();
    for (int r = 0; r < 2; r++) begin
      env.agents[r].cq_log = 2;
      env.agents[r].sq_log = 5;
      env.agents[r].hold_cq = 1;
      env.agents[r].max_batch = 31;
    end
    env.enable_rings(8'h07);
    traffic(20, 8'h01, trees);
    traffic(20, 8'h02, trees);
    env.cycles(2000);
    start = env.axi.cycle;
    traffic(400, 8'h04, trees);
    while (env.agents[2].busy()) begin
      env.cycles(10);
      if (env.axi.cycle - start > 200000) begin
        fx_report::error($sformatf("ring 2 stuck at %0d of 400 completions while rings 0 and 1 are blocked",
                                   env.agents[2].done_list.size()));
        env.finish(min_commands);
      end
    end
    $display("ring 2 finished 400 commands in %0d cycles; rings 0 and 1 wrote %0d and %0d",
             env.axi.cycle - start, env.agents[0].written, env.agents[1].written);
    for (int r = 0; r < 2; r++) begin
      if (env.agents[r].written != 4)
        fx_report::error($sformatf("blocked ring %0d wrote %0d completions into 4 entries", r, env.agents[r].written));
      env.agents[r].hold_cq = 0;
    end
    env.drain();
  endtask
endclass

// Descriptor fetch error halts its ring alone
class fx_test_fetch_error extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 600;
  endfunction

  task body();
    int unsigned trees[$] = '{33};
    int unsigned bad_slot = 10;
    int unsigned done3;
    bit [31:0] head, status, ints;
    fx_ring_agent a3 = env.agents[3];
    env.build(33, 2);
    env.hand_in_built();
    env.int_enable = 32'h0000_ff00;
    env.drv.write(fx_regs::IntEnable, env.int_enable);
    env.enable_rings(8'hff);
    env.mem.add_error(a3.sq_base + 64 * bad_slot, a3.sq_base + 64 * (bad_slot + 1), fx_axi_mem::KindFetch);

    traffic(30, 8'h08, trees);
    traffic(560, 8'hf7, trees);
    for (int r = 0; r < 8; r++)
      while (r != 3 && env.agents[r].busy()) env.cycles(10);
    env.cycles(1000);

    env.read_reg(fx_regs::ring(3, fx_regs::RingStatus), status);
    env.read_reg(fx_regs::ring(3, fx_regs::SqHead), head);
    env.read_reg(fx_regs::IntStatus, ints);
    done3 = a3.done_list.size();
    $display("ring 3: RING_STATUS 0x%0h SQ_HEAD %0d, %0d completions, INT_STATUS 0x%08h irq %0b",
             status, head, done3, ints, env.axi.irq);
    if (!status[0]) fx_report::error("ring 3 FETCH_ERROR not set");
    if (head > bad_slot) fx_report::error($sformatf("ring 3 SQ_HEAD %0d beyond the failed slot %0d", head, bad_slot));
    if (done3 != head)
      fx_report::error($sformatf("ring 3 completed %0d commands, SQ_HEAD says %0d were fetched", done3, head));
    if (!ints[11]) fx_report::error("INT_STATUS bit 11 not set after the fetch error");
    if (ints[15:8] != 8'h08) fx_report::error($sformatf("fetch error bits 0x%02h, only ring 3 expected", ints[15:8]));
    if (env.axi.irq !== 1'b1) fx_report::error("irq low with an enabled fetch error pending");
    if (env.mem.err_responses[fx_axi_mem::KindFetch] == 0) fx_report::error("no fetch error was injected");
    env.drv.write(fx_regs::IntStatus, 32'h0000_0800);
    env.cycles(4);
    if (env.axi.irq !== 1'b0) fx_report::error("irq still high after clearing the fetch error bit");

    // The lost descriptors are dropped, the ring re-enabled and run again
    env.mem.clear_errors();
    a3.posted.delete();
    env.sb.replay();
    env.wait_idle();
    a3.setup();
    env.expect_reg(fx_regs::ring(3, fx_regs::RingStatus), 0, 1, "FETCH_ERROR cleared by re-enable");
    traffic(40, 8'h08, trees);
    env.drain();
    min_commands = 560 + done3 + 40;
  endtask
endclass

// Node read error gives MEM_ERROR to the commands that need the node
class fx_test_node_error extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  task body();
    int unsigned trees[$] = '{34};
    fx_tree_image img;
    fx_node leaf, inner;
    env.builder.root_children_max = 3;
    env.build(34, 3);
    env.hand_in_built();
    img = env.builder.images[34];
    leaf = img.levels[0][img.levels[0].size() / 2];
    for (int i = 0; i < img.levels[1].size(); i++) begin
      fx_node candidate = img.levels[1][i];
      bit parent = 0;
      foreach (candidate.children[j]) if (candidate.children[j] == leaf) parent = 1;
      if (!parent) inner = candidate;
    end
    env.mem.add_error(env.mem.pool_base + 512 * leaf.id, env.mem.pool_base + 512 * leaf.id + 512,
                      fx_axi_mem::KindNodeRead);
    env.mem.add_error(env.mem.pool_base + 512 * inner.id, env.mem.pool_base + 512 * inner.id + 512,
                      fx_axi_mem::KindNodeRead);
    env.sb.bad_nodes[leaf.id] = 1;
    env.sb.bad_nodes[inner.id] = 1;
    env.enable_rings(8'hff);

    repeat (1000) begin
      fx_cmd c = env.lookup(34, OpSearch);
      case ($urandom_range(2))
        0: c.desc.key = leaf.keys[$urandom_range(leaf.keys.size() - 1)];
        1: c.desc.key = inner.keys[$urandom_range(inner.keys.size() - 1)] + $urandom_range(3);
        default: ;
      endcase
      env.agents[$urandom_range(7)].push(c);
    end
    env.drain();
    if (env.sb.mem_errors_expected == 0) fx_report::error("no command needed a failing node");
    $display("%0d SEARCHes needed a failing node", env.sb.mem_errors_expected);

    // Errors gone: the same keys are found, since failed nodes were never cached
    env.mem.clear_errors();
    env.sb.bad_nodes.delete();
    repeat (500) begin
      fx_cmd c = env.lookup(34, OpSearch);
      if ($urandom_range(1)) c.desc.key = leaf.keys[$urandom_range(leaf.keys.size() - 1)];
      env.agents[$urandom_range(7)].push(c);
    end
    env.drain();
    env.check_trees();
  endtask
endclass

// Reset in mid-traffic, an access in the first cycle after, empty trees after
class fx_test_reset extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 600;
  endfunction

  task body();
    int unsigned trees[$] = '{35, 36};
    longint unsigned done_before;
    bit ready_first;
    bit [31:0] data;
    env.build(35, 3);
    env.build(36, 2);
    env.hand_in_built();
    env.enable_rings(8'hff);
    traffic(3000, 8'hff, trees);
    env.cycles($urandom_range(3000, 800));
    done_before = env.completed();
    env.stop_agents();
    env.sb.replay();

    // Reset together with the memory path, driven from clock edges
    env.axi.rst_n <= 0;
    env.cycles($urandom_range(12, 3));
    env.axi.rst_n <= 1;
    @(posedge env.axi.clk);
    if (env.lite.awready !== 1'b0 || env.lite.wready !== 1'b0 || env.lite.arready !== 1'b0 ||
        env.lite.bvalid !== 1'b0 || env.lite.rvalid !== 1'b0)
      fx_report::error("register port not quiet in the first synchronizer cycle");
    @(posedge env.axi.clk);

    // Synchronized reset released here: present a read at once
    env.lite.arvalid <= 1;
    env.lite.araddr <= fx_regs::Id;
    env.lite.rready <= 1;
    @(posedge env.axi.clk);
    ready_first = env.lite.arready === 1'b1;
    while (env.lite.arready !== 1'b1) @(posedge env.axi.clk);
    env.lite.arvalid <= 0;
    do @(posedge env.axi.clk); while (env.lite.rvalid !== 1'b1);
    data = env.lite.rdata;
    env.lite.rready <= 0;
    @(posedge env.axi.clk);
    if (!ready_first) fx_report::error("register read presented in the first cycle after reset was not accepted in it");
    if (data != 32'h4658_0001) fx_report::error($sformatf("ID read 0x%08h after reset", data));
    $display("reset after %0d completions; first-cycle read accepted %0b", done_before, ready_first);

    // State after reset
    env.expect_reg(fx_regs::Ctrl, 0, '1, "CTRL after reset");
    env.expect_reg(fx_regs::IntEnable, 0, '1, "INT_ENABLE after reset");
    env.expect_reg(fx_regs::IntStatus, 0, '1, "INT_STATUS after reset");
    env.expect_reg(fx_regs::Status, 1, 32'hf, "STATUS after reset");
    for (int t = 0; t < NumTrees; t++) begin
      env.drv.write(fx_regs::TreeSel, t);
      env.expect_reg(fx_regs::TreeRoot, NodeNone, '1, $sformatf("root of tree %0d after reset", t));
      env.expect_reg(fx_regs::TreeInfo, 32'h100, 32'h10f, $sformatf("height and pin of tree %0d after reset", t));
      env.expect_reg(fx_regs::TreeCsn, 0, '1, $sformatf("CSN of tree %0d after reset", t));
    end
    for (int r = 0; r < NumRings; r++) begin
      env.expect_reg(fx_regs::ring(r, fx_regs::RingCtrl), 0, 1, "RING_CTRL after reset");
      env.expect_reg(fx_regs::ring(r, fx_regs::SqHead), 0, '1, "SQ_HEAD after reset");
      env.expect_reg(fx_regs::ring(r, fx_regs::CqTail), 0, '1, "CQ_TAIL after reset");
    end

    // Lookups on every tree find nothing
    foreach (env.agents[r]) begin
      env.agents[r].to_post.delete();
      env.agents[r].posted.delete();
    end
    foreach (env.sb.pending[t]) env.sb.pending[t].delete();
    env.model.reset();
    env.sb.reset();
    foreach (env.trees_in_use[i]) env.key_list[env.trees_in_use[i]].delete();
    env.configure();
    env.enable_rings(8'hff);
    for (int t = 0; t < NumTrees; t++) begin
      env.agents[t % 8].push(env.lookup(t, OpMin));
      env.agents[(t + 3) % 8].push(env.lookup(t, OpSearch));
    end
    env.drain();

    // Trees again, and traffic
    env.builder.reset_ids();
    env.build(35, 3);
    env.build(36, 2);
    env.hand_in_built();
    traffic(400, 8'hff, trees);
    env.drain();
    env.check_trees();
    min_commands = 128 + 400;
  endtask
endclass

// Interrupt status, enables and the irq line
class fx_test_interrupts extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 200;
  endfunction

  task check_irq(bit [31:0] enable_mask, string when);
    bit [31:0] status;
    env.read_reg(fx_regs::IntStatus, status);
    env.cycles(3);
    if (env.axi.irq !== |(status & enable_mask))
      fx_report::error($sformatf("%s: irq %b with INT_STATUS 0x%08h INT_ENABLE 0x%08h", when, env.axi.irq,
                                 status, enable_mask));
  endtask

  task body();
    int unsigned trees[$] = '{37};
    bit [31:0] status;
    env.build(37, 2);
    env.hand_in_built();
    env.enable_rings(8'hff);
    env.cycles(5);
    if (env.axi.irq !== 1'b0) fx_report::error("irq high before any command");

    traffic(100, 8'h55, trees);
    env.drain();
    env.read_reg(fx_regs::IntStatus, status);
    if (status[7:0] != 8'h55) fx_report::error($sformatf("completion bits 0x%02h, rings 0x55 completed", status[7:0]));
    if (status[16:8] != 0) fx_report::error($sformatf("error bits set: 0x%08h", status));
    check_irq(0, "all disabled");
    env.drv.write(fx_regs::IntEnable, 32'h0000_00aa);
    check_irq(32'haa, "enabled on idle rings");
    env.drv.write(fx_regs::IntEnable, 32'h0000_0004);
    check_irq(32'h04, "ring 2 enabled");
    env.drv.write(fx_regs::IntStatus, 32'h0000_0004);
    env.expect_reg(fx_regs::IntStatus, 32'h51, 32'h1ffff, "after clearing bit 2");
    check_irq(32'h04, "ring 2 cleared");
    env.drv.write(fx_regs::IntEnable, 32'h0001_ffff);
    check_irq(32'h1ffff, "all enabled");
    env.drv.write(fx_regs::IntStatus, 32'h0001_ffff);
    env.expect_reg(fx_regs::IntStatus, 0, 32'h1ffff, "after clearing all");
    check_irq(32'h1ffff, "all cleared");
    env.expect_reg(fx_regs::IntEnable, 32'h0001_ffff, 32'h1ffff, "INT_ENABLE read back");

    // Completion on an enabled ring raises irq
    traffic(100, 8'h02, trees);
    env.drain();
    env.expect_reg(fx_regs::IntStatus, 32'h2, 32'h1ffff, "ring 1 completion");
    check_irq(32'h1ffff, "ring 1 completion");
    if (env.axi.irq !== 1'b1) fx_report::error("irq low with ring 1 completion enabled");
    env.drv.write(fx_regs::IntStatus, 32'h2);
    check_irq(32'h1ffff, "ring 1 cleared");
    env.check_trees();
  endtask
endclass

// Register map: identity, reset values, strobes, unmapped offsets, read-only fields
class fx_test_registers extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 20;
  endfunction

  task body();
    int unsigned trees[$] = '{38};
    bit [31:0] data;
    env.expect_reg(fx_regs::Id, 32'h4658_0001, '1, "ID");
    env.expect_reg(fx_regs::Ctrl, 0, '1, "CTRL reset value");
    env.expect_reg(fx_regs::Status, 1, 32'hf, "STATUS idle");
    env.expect_reg(fx_regs::FatalCause, 0, '1, "FATAL_CAUSE");
    env.expect_reg(fx_regs::IntStatus, 0, '1, "INT_STATUS");
    env.expect_reg(fx_regs::IntEnable, 0, '1, "INT_ENABLE reset value");
    env.expect_reg(fx_regs::PoolBaseLo, fx_layout::PoolBase[31:0], '1, "POOL_BASE_LO");
    env.expect_reg(fx_regs::PoolBaseHi, fx_layout::PoolBase[47:32], 32'hffff, "POOL_BASE_HI");
    env.expect_reg(fx_regs::PoolSize, fx_layout::PoolNodes, '1, "POOL_SIZE");
    env.expect_reg(fx_regs::Bump, 0, '1, "BUMP reset value");
    env.expect_reg(fx_regs::StackDepth, 0, '1, "STACK_DEPTH reset value");
    env.expect_reg(fx_regs::LimboCount, 0, '1, "LIMBO_COUNT reset value");

    // Low address bits read as zero
    env.drv.write(fx_regs::PoolBaseLo, 32'hffff_ffff);
    env.expect_reg(fx_regs::PoolBaseLo, 32'hffff_fe00, '1, "POOL_BASE_LO bits 8:0");
    env.drv.write(fx_regs::FreeListBaseLo, 32'hffff_ffff);
    env.expect_reg(fx_regs::FreeListBaseLo, 32'hffff_ff80, '1, "FREE_LIST_BASE_LO bits 6:0");
    env.drv.write(fx_regs::ring(5, fx_regs::SqBaseLo), 32'hffff_ffff);
    env.expect_reg(fx_regs::ring(5, fx_regs::SqBaseLo), 32'hffff_ffc0, '1, "SQ_BASE_LO bits 5:0");
    env.drv.write(fx_regs::ring(5, fx_regs::CqBaseLo), 32'hffff_ffff);
    env.expect_reg(fx_regs::ring(5, fx_regs::CqBaseLo), 32'hffff_ffe0, '1, "CQ_BASE_LO bits 4:0");

    // Byte strobes
    env.drv.write(fx_regs::PoolSize, 32'h0000_0000);
    env.drv.write(fx_regs::PoolSize, 32'h1234_5678, 4'b0010);
    env.expect_reg(fx_regs::PoolSize, 32'h0000_5600, '1, "POOL_SIZE byte 1 only");
    env.drv.write(fx_regs::PoolSize, 32'h00ab_cdef, 4'b0101);
    env.expect_reg(fx_regs::PoolSize, 32'h00ab_56ef, '1, "POOL_SIZE bytes 0 and 2");
    env.drv.write(fx_regs::IntEnable, 32'hffff_ffff, 4'b0001);
    env.expect_reg(fx_regs::IntEnable, 32'h0000_00ff, 32'h1ffff, "INT_ENABLE byte 0");
    env.drv.write(fx_regs::IntEnable, 0);
    env.drv.write(fx_regs::TreeSel, 32'h0000_0015);
    env.drv.write(fx_regs::TreeSel, 32'h0000_002a, 4'b0000);
    env.expect_reg(fx_regs::TreeSel, 32'h15, 32'h3f, "TREE_SEL no strobes");

    // Unmapped offsets read zero, take writes silently
    begin
      bit [11:0] offsets[11] = '{12'h018, 12'h01c, 12'h044, 12'h05c, 12'h074, 12'h0fc, 12'h130, 12'h13c,
                                 12'h330, 12'h400, 12'hffc};
      foreach (offsets[i]) begin
        env.drv.write(offsets[i], 32'hdead_beef);
        env.expect_reg(offsets[i], 0, '1, $sformatf("unmapped 0x%03h", offsets[i]));
      end
    end

    // Read-only registers ignore writes
    env.drv.write(fx_regs::Id, 0);
    env.expect_reg(fx_regs::Id, 32'h4658_0001, '1, "ID after write");
    env.drv.write(fx_regs::TreeCsn, 32'h55);
    env.expect_reg(fx_regs::TreeCsn, 0, '1, "TREE_CSN after write");

    // Tree table: staging, version, pin
    env.configure();
    env.build(38, 2);
    env.hand_in_built();
    env.drv.write(fx_regs::TreeSel, 38);
    env.read_reg(fx_regs::TreeInfo, data);
    begin
      bit [15:0] version = data[31:16];
      env.drv.write(fx_regs::TreeInfo, 32'hffff_0000 | data[15:0]);
      env.expect_reg(fx_regs::TreeInfo, data, '1, "TREE_INFO version is read only and writes stage");
      env.drv.write(fx_regs::TreeRoot, 32'h1234);
      env.expect_reg(fx_regs::TreeRoot, env.builder.images[38].root, '1, "TREE_ROOT write only stages");
      env.drv.write(fx_regs::TreeRoot, env.builder.images[38].root);
      env.drv.write(fx_regs::TreeCmd, 1);
      env.expect_reg(fx_regs::TreeInfo, {version + 16'd1, data[15:0]}, '1, "TREE_CMD increments the version");
    end

    // Ring registers and a little traffic
    env.agents[2].sq_log = 4;
    env.agents[2].cq_log = 3;
    env.enable_rings(8'h04);
    env.expect_reg(fx_regs::ring(2, fx_regs::SqSize), 4, 32'hf, "SQ_SIZE");
    env.expect_reg(fx_regs::ring(2, fx_regs::CqSize), 3, 32'hf, "CQ_SIZE");
    env.expect_reg(fx_regs::ring(2, fx_regs::SqBaseLo), env.agents[2].sq_base[31:0], '1, "SQ_BASE_LO");
    env.expect_reg(fx_regs::ring(2, fx_regs::CqBaseHi), env.agents[2].cq_base[47:32], 32'hffff, "CQ_BASE_HI");
    traffic(20, 8'h04, trees);
    env.drain();
    env.cycles(50);
    env.expect_reg(fx_regs::ring(2, fx_regs::SqHead), 20 % 16, '1, "SQ_HEAD after 20");
    env.expect_reg(fx_regs::ring(2, fx_regs::SqTail), 20 % 16, '1, "SQ_TAIL after 20");
    env.expect_reg(fx_regs::ring(2, fx_regs::CqTail), 20 % 8, '1, "CQ_TAIL after 20");
    env.expect_reg(fx_regs::ring(2, fx_regs::CqHead), 20 % 8, '1, "CQ_HEAD after 20");
    env.expect_reg(fx_regs::ring(2, fx_regs::RingStatus), 0, 3, "RING_STATUS idle");
    env.expect_reg(fx_regs::TreeCsn, 0, '1, "TREE_CSN of tree 38");
    env.expect_reg(fx_regs::Bump, env.builder.bump, '1, "BUMP");

    // A submission ring size outside 1 to 12 disables fetching
    begin
      bit [47:0] base = env.agents[6].sq_base;
      longint unsigned fetches = env.mem.fetch_reads;
      env.drv.write(fx_regs::ring(6, fx_regs::RingCtrl), 0);
      env.drv.write(fx_regs::ring(6, fx_regs::SqBaseLo), base[31:0]);
      env.drv.write(fx_regs::ring(6, fx_regs::SqBaseHi), base[47:32]);
      env.drv.write(fx_regs::ring(6, fx_regs::SqSize), 13);
      env.drv.write(fx_regs::ring(6, fx_regs::CqBaseLo), env.agents[6].cq_base[31:0]);
      env.drv.write(fx_regs::ring(6, fx_regs::CqBaseHi), env.agents[6].cq_base[47:32]);
      env.drv.write(fx_regs::ring(6, fx_regs::CqSize), 4);
      env.drv.write(fx_regs::ring(6, fx_regs::RingCtrl), 1);
      env.drv.write(fx_regs::ring(6, fx_regs::SqTail), 1);
      env.cycles(500);
      env.expect_reg(fx_regs::ring(6, fx_regs::SqHead), 0, '1, "SQ_HEAD with SQ_SIZE 13");
      if (env.mem.fetch_reads != fetches) fx_report::error("a ring with SQ_SIZE 13 fetched");
      env.drv.write(fx_regs::ring(6, fx_regs::RingCtrl), 0);
    end

    // Writes that need IDLE are rejected while a slow node read is outstanding
    env.mem.read_latency = 3000;
    env.mem.read_jitter = 0;
    traffic(2, 8'h04, trees);
    env.cycles(200);
    env.expect_reg(fx_regs::Status, 0, 32'h9, "STATUS busy, no reject yet");
    env.drv.write(fx_regs::Bump, env.builder.bump + 5);
    env.expect_reg(fx_regs::Status, 32'h8, 32'h9, "REG_REJECT after a BUMP write while busy");
    env.expect_reg(fx_regs::Bump, env.builder.bump, '1, "BUMP kept");
    env.drv.write(fx_regs::Status, 32'h8);
    env.expect_reg(fx_regs::Status, 0, 32'h8, "REG_REJECT cleared by writing 1");
    env.drv.write(fx_regs::StackDepth, 5);
    env.expect_reg(fx_regs::Status, 32'h8, 32'h8, "REG_REJECT after a STACK_DEPTH write while busy");
    env.expect_reg(fx_regs::StackDepth, 0, '1, "STACK_DEPTH kept");
    env.drv.write(fx_regs::Status, 32'h8);
    env.drv.write(fx_regs::TreeSel, 38);
    env.read_reg(fx_regs::TreeInfo, data);
    env.drv.write(fx_regs::TreeRoot, NodeNone);
    env.drv.write(fx_regs::TreeInfo, 0);
    env.drv.write(fx_regs::TreeCmd, 1);
    env.expect_reg(fx_regs::Status, 32'h8, 32'h8, "REG_REJECT after TREE_CMD while busy");
    env.expect_reg(fx_regs::TreeInfo, data, '1, "tree 38 unchanged by a rejected TREE_CMD");
    env.expect_reg(fx_regs::TreeRoot, env.builder.images[38].root, '1, "root of tree 38 kept");
    env.expect_reg(fx_regs::ring(2, fx_regs::RingStatus), 2, 3, "ring 2 ACTIVE");
    env.drv.write(fx_regs::Status, 32'h8);
    env.mem.read_latency = 4;
    env.drain();
    env.expect_reg(fx_regs::Status, 1, 32'hf, "idle again");
  endtask
endclass

// Back-to-back commands on one key from every ring at varying offsets
class fx_test_same_key extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 1500;
  endfunction

  task body();
    int unsigned trees[$] = '{45, 46};
    int unsigned pushed = 0;
    env.builder.root_children_max = 3;
    env.build(45, 2);
    env.build(46, 3);
    env.hand_in_built();
    env.enable_rings(8'hff);
    for (int round = 0; round < 100; round++) begin
      int unsigned tree = trees[round % 2];
      key_t key = env.pick_key(tree);
      for (int r = 0; r < NumRings; r++) begin
        repeat ($urandom_range(6)) begin
          env.agents[r].push(env.lookup(tree));
          pushed++;
        end
        repeat ($urandom_range(4, 1)) begin
          bit [7:0] ops[5] = '{OpSearch, OpSearch, OpInsert, OpDelete, OpCount};
          fx_cmd c = env.lookup(tree, ops[$urandom_range(4)]);
          c.desc.key = key;
          c.desc.upper_key = key;
          env.agents[r].push(c);
          pushed++;
        end
      end
      env.cycles($urandom_range(200));
    end
    min_commands = pushed;
    env.drain();
    env.check_trees();
  endtask
endclass

// Completion write error is fatal: every ring stops fetching
class fx_test_fatal extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 50;
  endfunction

  task body();
    int unsigned trees[$] = '{47};
    bit [31:0] status, cause, ints, heads[8];
    longint unsigned done_at_fatal;
    fx_ring_agent a4 = env.agents[4];
    env.build(47, 2);
    env.hand_in_built();
    env.int_enable = 32'h0001_0000;
    env.drv.write(fx_regs::IntEnable, env.int_enable);
    env.enable_rings(8'hff);
    traffic(200, 8'hef, trees);
    env.wait_agents();
    env.mem.add_error(a4.cq_base + 32 * 5, a4.cq_base + 32 * 6, fx_axi_mem::KindCplWrite);
    traffic(20, 8'h10, trees);
    env.cycles(3000);

    env.read_reg(fx_regs::Status, status);
    env.read_reg(fx_regs::FatalCause, cause);
    env.read_reg(fx_regs::IntStatus, ints);
    $display("after the completion write error: STATUS 0x%0h FATAL_CAUSE 0x%0h INT_STATUS 0x%08h irq %0b",
             status, cause, ints, env.axi.irq);
    if (env.mem.err_responses[fx_axi_mem::KindCplWrite] == 0) fx_report::error("no completion write error injected");
    if (!status[1]) fx_report::error("STATUS.FATAL not set");
    if (cause != 32'h2) fx_report::error($sformatf("FATAL_CAUSE 0x%0h, expected 0x2", cause));
    if (!ints[16]) fx_report::error("INT_STATUS bit 16 not set");
    if (env.axi.irq !== 1'b1) fx_report::error("irq low with the fatal bit enabled");

    // Nothing new is fetched on any ring
    for (int r = 0; r < 8; r++) env.read_reg(fx_regs::ring(r, fx_regs::SqHead), heads[r]);
    done_at_fatal = env.completed();
    traffic(80, 8'hef, trees);
    env.cycles(3000);
    for (int r = 0; r < 8; r++) env.expect_reg(fx_regs::ring(r, fx_regs::SqHead), heads[r], '1,
                                                $sformatf("ring %0d SQ_HEAD after the fatal error", r));
    if (env.completed() != done_at_fatal)
      fx_report::error($sformatf("%0d commands completed after the fatal error with nothing fetched",
                                 env.completed() - done_at_fatal));
    env.stop_agents();
    env.sb.replay();
  endtask
endclass

// Lookups that mostly miss the node cache, with disorder on the read channel
class fx_test_lookup_miss extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 8000;
  endfunction

  task body();
    int unsigned trees[$] = '{50, 51};
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_max = 2;
    env.build(50, 5);
    env.builder.fill = fx_tree_builder::FillRandom;
    env.builder.root_children_min = 8;
    env.builder.root_children_max = 8;
    env.build(51, 4);
    $display("tree 50: %0d nodes, tree 51: %0d nodes", env.builder.images[50].node_count,
             env.builder.images[51].node_count);
    env.hand_in_built();
    env.enable_rings(8'hff);
    for (int phase = 0; phase < 8; phase++) begin
      env.mem.set_backpressure(phase == 0 ? 100 : $urandom_range(90, 40));
      env.mem.read_latency = $urandom_range(40, 4);
      env.mem.read_jitter = 60;
      env.mem.interleave = phase % 2;
      traffic(1000, 8'hff, trees, 10);
      env.drain();
      $display("phase %0d: %0d commands done, %0d node reads", phase, env.completed(), env.mem.node_reads);
    end
    env.check_trees();
  endtask
endclass

// Trees replaced through TREE_CMD between bursts, and result registers after a ring re-enable
class fx_test_tree_swap extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 2400;
  endfunction

  task body();
    int unsigned trees[$] = '{52, 53, 54};
    env.builder.root_children_max = 5;
    env.build(52, 3);
    env.build(53, 2);
    env.build(54, 1);
    env.hand_in_built();
    env.enable_rings(8'hff);
    for (int round = 0; round < 8; round++) begin
      traffic(250, 8'hff, trees, 10);
      env.drain();

      // New trees on fresh node ids, handed in while idle
      for (int i = 0; i < 3; i++) begin
        env.builder.fill = fx_tree_builder::fill_e'($urandom_range(2));
        env.builder.keys = fx_tree_builder::keys_e'($urandom_range(2));
        env.build(trees[i], $urandom_range(4));
      end
      env.hand_in_built();
      $display("round %0d: trees of heights %0d %0d %0d", round, env.builder.images[52].height,
               env.builder.images[53].height, env.builder.images[54].height);
    end

    // Re-enabled ring composes from zeroed result registers
    for (int r = 0; r < NumRings; r++) begin
      fx_cmd c = env.lookup(52, OpSearch);
      c.desc.flags.result_write = 1;
      c.desc.flags.result_index = r % 4;
      env.agents[r].push(c);
    end
    env.drain();
    for (int r = 0; r < NumRings; r++) begin
      env.agents[r].setup();
      for (int i = 0; i < 50; i++) begin
        fx_cmd c = env.lookup(52, $urandom_range(1) ? OpSearch : OpSucc);
        c.desc.compose[0] = '{enable: 1, src_index: i % 4, value_half: i % 2, src_offset: 0,
                              dst_offset: 0, width: 64, reserved: 0};
        if (i % 3 == 0) begin
          c.desc.flags.result_write = 1;
          c.desc.flags.result_index = $urandom_range(3);
        end
        env.agents[r].push(c);
      end
    end
    env.drain();
    env.check_trees();
  endtask
endclass

// Random INSERT and DELETE mixed with lookups from every ring, trees checked after each phase
class fx_test_update_random extends fx_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 8000;
  endfunction

  // Odd phases mostly delete, so leaves underflow and merge
  function fx_cmd update(int unsigned tree, bit shrink);
    fx_cmd c;
    int unsigned pick = $urandom_range(99);
    if (pick < (shrink ? 20 : 40)) begin
      c = env.lookup(tree);
    end else if (pick < (shrink ? 35 : 75)) begin
      c = env.lookup(tree, OpInsert);
      if ($urandom_range(3) == 0) c.desc.key = {$urandom, $urandom};
    end else begin
      c = env.lookup(tree, OpDelete);
    end
    return c;
  endfunction

  task body();
    int unsigned trees[$] = '{55, 56, 57, 58};
    int unsigned phases = 8;
    void'($value$plusargs("PHASES=%d", phases));
    min_commands = phases * 1000;
    env.builder.root_children_max = 3;
    env.build(55, 0);
    env.build(56, 1);
    env.build(57, 2);
    env.builder.keys = fx_tree_builder::KeysDense;
    env.build(58, 3);
    env.hand_in_built();
    foreach (env.agents[r]) begin
      env.agents[r].sq_log = $urandom_range(7, 2);
      env.agents[r].cq_log = $urandom_range(7, 1);
      env.agents[r].max_batch = $urandom_range(20, 1);
    end
    env.enable_rings(8'hff);
    for (int phase = 0; phase < phases; phase++) begin
      env.mem.set_backpressure(phase % 2 ? $urandom_range(100, 40) : 100);
      env.mem.read_jitter = $urandom_range(20);
      repeat (1000) begin
        int unsigned tree = trees[$urandom_range(trees.size() - 1)];
        fx_cmd c = update(tree, phase % 2);
        if ($urandom_range(9) == 0) chain(c);
        env.agents[$urandom_range(7)].push(c);
      end
      env.drain();
      foreach (trees[i]) begin
        env.key_list[trees[i]].delete();
        foreach (env.model.trees[trees[i]].kv[k]) env.key_list[trees[i]].push_back(k);
      end
      $display("phase %0d: %0d done, keys %0d %0d %0d %0d, CSN %0d %0d %0d %0d", phase, env.completed(),
               env.model.trees[55].size(), env.model.trees[56].size(), env.model.trees[57].size(),
               env.model.trees[58].size(), env.model.csn[55], env.model.csn[56], env.model.csn[57],
               env.model.csn[58]);
      env.check_trees();
    end
    foreach (trees[i]) begin
      env.drv.write(fx_regs::TreeSel, trees[i]);
      env.expect_reg(fx_regs::TreeCsn, env.model.csn[trees[i]], '1, $sformatf("TREE_CSN of tree %0d", trees[i]));
    end
  endtask
endclass
