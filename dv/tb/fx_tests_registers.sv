// Register writes that overlap traffic

// Commands posted right behind a flush whose node writes are answered late.
// Every new id comes from the free stack and deletes merge leaves, so a
// command started during the flush could free into limbo and wait on the
// stack. No completion may be written while FLUSH_BUSY reads 1.
class fx_test_flush_traffic extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 400;
  endfunction

  function longint unsigned completions_seen();
    longint unsigned n = 0;
    foreach (env.agents[r]) n += env.agents[r].written + env.mem.cpl_writes[r].size();
    return n;
  endfunction

  task body();
    int unsigned holds[4] = '{600, 1500, 1000, 600};
    int unsigned pushed = 0;
    key_t doomed[$];
    bit [31:0] ctrl, status;
    env.builder.dense_ids = 1;
    env.builder.fill = fx_tree_builder::FillMin;
    env.builder.root_children_min = 20;
    env.builder.root_children_max = 20;
    env.build(0, 2);
    env.build(2, 2);
    env.builder.fill = fx_tree_builder::FillMax;
    env.builder.root_children_min = 25;
    env.builder.root_children_max = 25;
    env.build(1, 2);
    env.hand_in_built();
    env.set_pool_size(env.builder.bump);
    env.model.tight = 1;
    env.balance = 1;
    env.enable_rings();

    foreach (holds[round]) begin
      longint unsigned seen_at_start;
      longint unsigned busy_reads = 0;

      // Merges put ids on the free stack, for the flush to spill and the inserts to take
      doomed = env.key_list[2];
      doomed.shuffle();
      for (int i = 0; i < 60 && i < doomed.size(); i++) begin
        post_any(cmd(OpDelete, 2, doomed[i]));
        pushed++;
      end
      settle();
      doomed = env.key_list[0];
      doomed.shuffle();
      env.wait_idle();
      env.mem.write_latency = holds[round];
      seen_at_start = completions_seen();
      env.drv.read(fx_regs::Ctrl, ctrl);
      env.drv.write(fx_regs::Ctrl, ctrl | 2);
      for (int i = 0; i < 40; i++) begin
        post_any(cmd(OpDelete, 0, doomed.pop_front()), 8'h0f);
        post_any(insert_new(1), 8'hf0);
        pushed += 2;
      end

      // Poll until the flush ends; completions may appear only after it
      do begin
        env.read_reg(fx_regs::Status, status);
        if (status[2]) begin
          busy_reads++;
          if (completions_seen() != seen_at_start) break;
        end
      end while (status[2] && busy_reads < 20000);
      if (status[2] && completions_seen() != seen_at_start)
        fx_report::error($sformatf("round %0d: a completion was written while FLUSH_BUSY", round));
      if (busy_reads == 0) fx_report::error($sformatf("round %0d: FLUSH_BUSY never read as 1", round));
      $display("round %0d: flush with write latency %0d read busy %0d times", round, holds[round], busy_reads);
      env.mem.write_latency = 2;
      env.wait_agents(200000);
      settle();
    end
    min_commands = pushed;
  endtask
endclass

// A ring disabled and enabled again while a descriptor fetch of it is
// outstanding. The late beats belong to the old ring and must be dropped,
// so that the commands posted after the restart complete exactly once.
class fx_test_ring_reenable extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 6;
  endfunction

  // Restart without touching base or size, which the ring keeps
  task restart(fx_ring_agent agent);
    agent.configuring = 1;
    agent.posted.delete();
    agent.posted_count = 0;
    agent.consumed = 0;
    agent.released = 0;
    agent.written = 0;
    env.mem.clear_range(agent.cq_base, 32 * agent.cq_entries());
    env.mem.cpl_writes[agent.ring].delete();
    env.drv.write(fx_regs::ring(agent.ring, fx_regs::RingCtrl), 0);
    env.drv.write(fx_regs::ring(agent.ring, fx_regs::RingCtrl), 1);
    env.sb.reset_ring(agent.ring);
    agent.configuring = 0;
  endtask

  task body();
    fx_ring_agent agent = env.agents[0];
    bit [31:0] data;
    env.builder.root_children_max = 3;
    env.build(5, 3);
    env.hand_in_built();
    agent.sq_log = 3;
    agent.cq_log = 3;
    env.enable_rings(8'h01);

    for (int round = 0; round < 3; round++) begin
      longint unsigned fetches;
      int unsigned fresh = 2 + round;

      // Descriptors whose fetch is still on its way at the restart
      env.mem.read_latency = 400;
      env.mem.read_jitter = 0;
      fetches = env.mem.fetch_reads;
      agent.push(env.lookup(5, OpSearch));
      agent.push(env.lookup(5, OpSearch));
      env.cycles(200);
      if (env.mem.fetch_reads == fetches) $fatal(1, "round %0d: no fetch issued before the restart", round);
      env.expect_reg(fx_regs::ring(0, fx_regs::RingStatus), 2, 3, "ring 0 ACTIVE before the restart");
      env.expect_reg(fx_regs::ring(0, fx_regs::SqHead), 0, '1, "SQ_HEAD before the restart");
      restart(agent);
      env.mem.read_latency = 4;
      env.mem.read_jitter = 3;

      // The old fetch's slots are posted again with other commands
      for (int i = 0; i < fresh; i++) agent.push(env.lookup(5));
      env.wait_agents(20000);
      env.wait_idle();
      env.cycles(100);
      if (agent.written != fresh)
        fx_report::error($sformatf("round %0d: %0d completions written after the restart, %0d posted", round,
                                   agent.written, fresh));
      env.expect_reg(fx_regs::ring(0, fx_regs::SqHead), fresh, '1, "SQ_HEAD after the restart");
      env.expect_reg(fx_regs::ring(0, fx_regs::CqTail), fresh, '1, "CQ_TAIL after the restart");
      env.expect_reg(fx_regs::ring(0, fx_regs::RingStatus), 0, 3, "ring 0 at rest");
      env.read_reg(fx_regs::IntStatus, data);
      if (data[8]) fx_report::error("fetch error interrupt after a restart");
      env.sb.replay();
      restart(agent);
    end
  endtask
endclass

// Pool and free-list registers written while commands run. A write that
// arrives while the engine is busy sets REG_REJECT and changes nothing, so
// no command sees a changed pool and none completes NO_SPACE.
class fx_test_pool_write_busy extends fx_update_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 600;
  endfunction

  // One write, then the register must hold the new value or, if rejected, the old one
  task write_checked(bit [11:0] addr, bit [31:0] value, bit [31:0] mask, string name,
                     ref longint unsigned rejected, ref longint unsigned taken);
    bit [31:0] old_value, status;
    env.read_reg(addr, old_value);
    env.drv.write(addr, value);
    env.read_reg(fx_regs::Status, status);
    if (status[3]) begin
      rejected++;
      env.expect_reg(addr, old_value, mask, $sformatf("%s kept after a rejected write", name));
      env.drv.write(fx_regs::Status, 32'h8);
    end else begin
      taken++;
      env.expect_reg(addr, value, mask, $sformatf("%s after a write that was taken", name));
    end
  endtask

  task body();
    int unsigned trees[$] = '{1, 2};
    int unsigned pushed = 0;
    longint unsigned rejected = 0;
    longint unsigned taken = 0;
    bit [31:0] data;
    env.builder.root_children_max = 3;
    env.build(1, 2);
    env.build(2, 2);
    env.hand_in_built();
    env.enable_rings();

    // Each register rejected while a slow node read holds a command in flight
    env.mem.read_latency = 3000;
    env.mem.read_jitter = 0;
    traffic(2, 8'h01, trees);
    env.cycles(200);
    env.expect_reg(fx_regs::Status, 0, 32'h9, "STATUS busy, no reject yet");
    begin
      bit [11:0] addrs[5] = '{fx_regs::PoolBaseLo, fx_regs::PoolBaseHi, fx_regs::PoolSize,
                               fx_regs::FreeListBaseLo, fx_regs::FreeListBaseHi};
      bit [31:0] masks[5] = '{32'hffff_fe00, 32'h0000_ffff, '1, 32'hffff_ff80, 32'h0000_ffff};
      string names[5] = '{"POOL_BASE_LO", "POOL_BASE_HI", "POOL_SIZE", "FREE_LIST_BASE_LO",
                          "FREE_LIST_BASE_HI"};
      foreach (addrs[i]) begin
        env.read_reg(addrs[i], data);
        env.drv.write(addrs[i], ~data);
        env.expect_reg(fx_regs::Status, 32'h8, 32'h9, $sformatf("REG_REJECT after a %s write while busy", names[i]));
        env.expect_reg(addrs[i], data, masks[i], $sformatf("%s kept", names[i]));
        env.drv.write(fx_regs::Status, 32'h8);
        env.expect_reg(fx_regs::Status, 0, 32'h8, "REG_REJECT cleared");
      end
    end
    env.mem.read_latency = 4;
    env.mem.read_jitter = 3;
    settle();

    // POOL_SIZE moved between two values far above need while set operations and inserts run
    for (int round = 0; round < 10; round++) begin
      bit done = 0;
      for (int i = 0; i < 60; i++) begin
        int unsigned pick = $urandom_range(9);
        if (pick < 3) post_any(set_cmd(OpUnion, 1, 2, 30 + $urandom_range(20)));
        else if (pick < 8) post_any(insert_new($urandom_range(2, 1)));
        else post_any(env.lookup($urandom_range(2, 1)));
        pushed++;
      end
      fork
        begin
          env.wait_agents();
          done = 1;
        end
        while (!done) begin
          write_checked(fx_regs::PoolSize, fx_layout::PoolNodes - 1 - $urandom_range(1), '1, "POOL_SIZE",
                        rejected, taken);
          env.cycles($urandom_range(6));
        end
      join
      env.set_pool_size(fx_layout::PoolNodes);
      settle();

      // Outputs emptied for the next round
      for (int t = 30; t <= 50; t++)
        foreach (env.key_list[t][k]) begin
          post_any(cmd(OpDelete, t, env.key_list[t][k]));
          pushed++;
        end
      settle();
    end
    $display("POOL_SIZE writes under traffic: %0d rejected, %0d taken", rejected, taken);
    if (rejected == 0) fx_report::error("no POOL_SIZE write arrived while the engine was busy");
    if (env.sb.status_count[StatusNoSpace] != 0)
      fx_report::error($sformatf("%0d commands completed NO_SPACE", env.sb.status_count[StatusNoSpace]));
    min_commands = pushed;
  endtask
endclass
