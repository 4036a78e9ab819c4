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
