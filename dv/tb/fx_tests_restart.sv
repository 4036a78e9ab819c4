// Ring restarts while descriptors are on their way or wait for completion slots

class fx_restart_test extends fx_update_test;
  localparam int unsigned Tree = 5;

  // Tags of commands posted before the restart under test, and the leaf
  // each one reads. Every old command gets a leaf that nothing has read, so
  // the read of that leaf on the port shows that it was dispatched.
  bit old_tags[bit [15:0]];
  bit [31:0] old_leaf[bit [15:0]];
  bit leaf_taken[bit [31:0]];
  bit [15:0] next_old_tag = 16'ha000;
  bit [15:0] next_new_tag = 16'h5000;
  int unsigned pushed;

  function new(fx_env env);
    super.new(env);
  endfunction

  function fx_cmd old_search();
    fx_cmd c = env.lookup(Tree, OpSearch);
    fx_node leaves[$] = env.builder.images[Tree].levels[0];
    fx_node leaf;
    leaves.shuffle();
    foreach (leaves[i])
      if (!leaf_taken.exists(leaves[i].id) && env.mem.reads_of(leaves[i].id) == 0) begin
        leaf = leaves[i];
        break;
      end
    if (leaf == null) $fatal(1, "no unread leaf left for a command");
    leaf_taken[leaf.id] = 1;
    c.desc.key = leaf.keys[$urandom_range(leaf.keys.size() - 1)];
    c.desc.tag = next_old_tag++;
    old_tags[c.desc.tag] = 1;
    old_leaf[c.desc.tag] = leaf.id;
    pushed++;
    return c;
  endfunction

  function fx_cmd new_search();
    fx_cmd c = env.lookup(Tree, OpSearch);
    c.desc.tag = next_new_tag++;
    pushed++;
    return c;
  endfunction

  // The software side of a ring after a restart: nothing posted, nothing
  // consumed, an empty completion ring in memory
  function void forget_ring(fx_ring_agent agent);
    agent.posted.delete();
    agent.to_post.delete();
    agent.posted_count = 0;
    agent.consumed = 0;
    agent.released = 0;
    agent.written = 0;
    env.mem.clear_range(agent.cq_base, 32 * agent.cq_entries());
    env.mem.cpl_writes[agent.ring].delete();
    env.sb.reset_ring(agent.ring);
  endfunction

  // Restart of a ring at rest, which must be taken
  task restart_at_rest(fx_ring_agent agent);
    agent.configuring = 1;
    forget_ring(agent);
    env.drv.write(fx_regs::ring(agent.ring, fx_regs::RingCtrl), 0);
    env.drv.write(fx_regs::ring(agent.ring, fx_regs::RingCtrl), 1);
    env.expect_reg(fx_regs::ring(agent.ring, fx_regs::RingCtrl), 1, 1, "RING_CTRL.ENABLE after a restart at rest");
    agent.configuring = 0;
  endtask

  // Completion writes of old commands in cycles after from and up to to,
  // each reported as an error unless when is empty
  function int unsigned old_between(int unsigned ring, longint unsigned from, longint unsigned to, string when = "");
    int unsigned found = 0;
    foreach (env.mem.cpl_history[ring][i]) begin
      fx_axi_mem::cpl_write_t cw = env.mem.cpl_history[ring][i];
      fx_cpl_t cpl = cw.data;
      if (cw.cycle <= from || cw.cycle > to || !old_tags.exists(cpl.tag)) continue;
      found++;
      if (when != "")
        fx_report::error($sformatf("%s: completion of a command posted before the restart written at cycle %0d, restart write at %0d, slot %0d: %s",
                                   when, cw.cycle, from, (cw.addr - env.agents[ring].cq_base) / 32,
                                   fx_cmd::cpl_sprint(cpl)));
    end
    return found;
  endfunction

  // Old commands of this trial whose leaf was read by the cycle given and
  // whose completion was not written by then. Such a command was dispatched
  // and had not completed.
  function int unsigned dispatched_open(int unsigned ring, bit [15:0] tags[$], longint unsigned cycle, output string list);
    int unsigned found = 0;
    list = "";
    foreach (tags[i]) begin
      bit [31:0] leaf = old_leaf[tags[i]];
      bit done = 0;
      if (!env.mem.node_first_read.exists(leaf) || env.mem.node_first_read[leaf] > cycle) continue;
      foreach (env.mem.cpl_history[ring][j]) begin
        fx_cpl_t cpl = env.mem.cpl_history[ring][j].data;
        if (cpl.tag == tags[i] && env.mem.cpl_history[ring][j].cycle <= cycle) done = 1;
      end
      if (done) continue;
      found++;
      list = {list, $sformatf(" tag 0x%04h (leaf %0d read at cycle %0d)", tags[i], leaf, env.mem.node_first_read[leaf])};
    end
    return found;
  endfunction

  // After a taken restart the first descriptor posted completes in slot 0
  // with phase 1 and the model's result
  task first_after_restart(fx_ring_agent agent, string when);
    fx_cmd c = new_search();
    agent.push(c);
    env.wait_agents(100000);
    if (agent.written != 1)
      fx_report::error($sformatf("%s: %0d completion writes for the one command posted after the restart", when,
                                 agent.written));
    if (!c.done) fx_report::error($sformatf("%s: the first command after the restart did not complete", when));
    else if (c.cpl.phase != 1) fx_report::error($sformatf("%s: first completion after the restart has phase 0", when));
    env.wait_idle();
    env.sb.replay();
  endtask
endclass

// Ring 0 with 32 submission and 4 completion entries and no completion
// returned: ten SEARCHes posted, four complete and six wait for a slot. A
// restart then must be taken, drop the six and complete none of them.
class fx_test_ring_restart_waiting extends fx_restart_test;
  function new(fx_env env);
    super.new(env);
    min_commands = 7;
  endfunction

  task body();
    fx_ring_agent agent = env.agents[0];
    bit [31:0] ctrl, status, sq_head, cq_tail;
    longint unsigned write_cycle;
    env.builder.root_children_max = 4;
    env.build(Tree, 3);
    env.hand_in_built();
    agent.sq_log = 5;
    agent.cq_log = 2;
    agent.hold_cq = 1;
    env.enable_rings(8'h01);

    for (int i = 0; i < 10; i++) agent.push(old_search());
    env.cycles(600);
    env.read_reg(fx_regs::ring(0, fx_regs::SqHead), sq_head);
    env.read_reg(fx_regs::ring(0, fx_regs::CqTail), cq_tail);
    env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), status);
    $display("before the restart: %0d completions written, SQ_HEAD %0d, CQ_TAIL %0d, RING_STATUS 0x%0h", agent.written,
             sq_head, cq_tail, status);
    if (agent.written != 4 || sq_head != 10 || !status[1])
      $fatal(1, "ring 0 not in the state the test needs: four completions written and ten descriptors fetched");

    // The restart, with the agent kept off the ring
    agent.configuring = 1;
    env.drv.write(fx_regs::ring(0, fx_regs::RingCtrl), 0);
    write_cycle = env.axi.cycle;
    env.drv.write(fx_regs::ring(0, fx_regs::RingCtrl), 1);
    env.read_reg(fx_regs::ring(0, fx_regs::RingCtrl), ctrl);
    env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), status);
    env.read_reg(fx_regs::ring(0, fx_regs::SqHead), sq_head);
    env.read_reg(fx_regs::ring(0, fx_regs::CqTail), cq_tail);
    $display("after the restart: RING_CTRL 0x%0h RING_STATUS 0x%0h SQ_HEAD %0d CQ_TAIL %0d", ctrl, status, sq_head,
             cq_tail);

    // No command of the ring was dispatched without its completion, so the
    // enable is taken
    if (!ctrl[0] || status[2])
      fx_report::error($sformatf("enable refused with every dispatched command completed (RING_CTRL 0x%0h RING_STATUS 0x%0h)",
                                 ctrl, status));
    if (sq_head != 0 || cq_tail != 0)
      fx_report::error($sformatf("SQ_HEAD %0d and CQ_TAIL %0d after a taken restart, expected 0 and 0", sq_head, cq_tail));

    // The six waiting descriptors are dropped and none completes
    env.cycles(400);
    if (old_between(0, write_cycle, '1, "restart with six descriptors waiting") != 0) begin
      min_commands = 0;
      return;
    end
    agent.hold_cq = 0;
    forget_ring(agent);
    agent.configuring = 0;
    first_after_restart(agent, "after the restart");
    env.expect_reg(fx_regs::ring(0, fx_regs::RingStatus), 0, 3, "ring 0 at rest");

    // Three more in order, and still nothing old
    for (int i = 0; i < 3; i++) agent.push(new_search());
    env.drain();
    void'(old_between(0, write_cycle, '1, "after the commands posted since the restart"));
    min_commands = pushed - 6;
  endtask
endclass

// RING_CTRL written 0 while a fetch of one or several descriptors is
// outstanding, then 1 with its handshake placed on every cycle from before
// the fetch's first R beat to well after its commands complete. A taken
// restart must complete no old command, and the first descriptor posted
// after it completes in slot 0 with phase 1. A refused one leaves the ring
// as it was and its commands complete into it.
class fx_test_ring_restart_fetch extends fx_restart_test;
  // Offsets of the write's handshake from the last R beat's, by burst size
  bit covered[int unsigned][int];
  int unsigned refusals;
  int unsigned takes;
  int unsigned violations;

  function new(fx_env env);
    super.new(env);
    min_commands = 50;
  endfunction

  // A register write presented on the port in the first cycle from at. The
  // caller holds the driver's lock. Returns the cycle of the later of the
  // address and data handshakes.
  task timed_write(bit [11:0] addr, bit [31:0] data, longint unsigned at, output longint unsigned handshake);
    bit aw_done = 0, w_done = 0;
    longint unsigned aw_cycle, w_cycle;
    while (env.axi.cycle < at) @(posedge env.axi.clk);
    env.lite.awvalid <= 1;
    env.lite.awaddr <= addr;
    env.lite.wvalid <= 1;
    env.lite.wdata <= data;
    env.lite.wstrb <= 4'hf;
    env.lite.bready <= 1;
    while (!(aw_done && w_done)) begin
      @(posedge env.axi.clk);
      if (env.axi.cycle > at + 2000) $fatal(1, "register write 0x%03h: no handshake", addr);
      if (!aw_done && env.lite.awvalid === 1'b1 && env.lite.awready === 1'b1) begin
        aw_done = 1;
        aw_cycle = env.axi.cycle;
        env.lite.awvalid <= 0;
      end
      if (!w_done && env.lite.wvalid === 1'b1 && env.lite.wready === 1'b1) begin
        w_done = 1;
        w_cycle = env.axi.cycle;
        env.lite.wvalid <= 0;
      end
    end
    handshake = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
    do begin
      @(posedge env.axi.clk);
      if (env.axi.cycle > at + 4000) $fatal(1, "register write 0x%03h: no response", addr);
    end while (env.lite.bvalid !== 1'b1);
    if (env.lite.bresp != 2'b00) fx_report::error($sformatf("register write 0x%03h: bresp %0d", addr, env.lite.bresp));
    env.lite.bready <= 0;
  endtask

  // One restart. The fetch's data is held and let go rel cycles after the
  // planned write, so the write's handshake lands near the last beat.
  // Returns the handshake's offset from the last beat's.
  task trial(int unsigned n, int rel, output int offset);
    fx_ring_agent agent = env.agents[0];
    longint unsigned fetches = env.mem.fetch_reads;
    longint unsigned begin_cycle = env.axi.cycle;
    longint unsigned at, handshake, last_beat, start;
    int lead;
    bit [15:0] tags[$];
    string open_list;
    bit [31:0] ctrl, status, sq_head, cq_tail;
    int unsigned beats_before = env.mem.fetch_last_beat[0].size();
    string what;

    // n descriptors in one fetch, whose data the memory holds
    env.mem.fetch_release[0] = '1;
    for (int i = 0; i < n; i++) begin
      fx_cmd c = old_search();
      tags.push_back(c.desc.tag);
      agent.push(c);
    end
    start = env.axi.cycle;
    while (env.mem.fetch_reads == fetches || agent.to_post.size() != 0) begin
      env.cycles(1);
      if (env.axi.cycle - start > 5000) $fatal(1, "no descriptor fetch for %0d posted descriptors", n);
    end
    env.cycles(20);
    if (env.mem.fetch_reads != fetches + 1)
      $fatal(1, "%0d descriptors went out in %0d fetches, the trial needs one", n, env.mem.fetch_reads - fetches);

    // Disable, then the timed enable. The agent stays off the ring until
    // the outcome is known.
    agent.configuring = 1;
    env.drv.write(fx_regs::ring(0, fx_regs::RingCtrl), 0);
    env.drv.lock.get();
    lead = (rel < 0) ? -rel : 0;
    at = env.axi.cycle + 20 + lead;
    env.mem.fetch_release[0] = longint'(at) + rel;
    timed_write(fx_regs::ring(0, fx_regs::RingCtrl), 1, at, handshake);
    env.drv.lock.put();
    env.read_reg(fx_regs::ring(0, fx_regs::RingCtrl), ctrl);
    env.read_reg(fx_regs::ring(0, fx_regs::RingStatus), status);
    env.read_reg(fx_regs::ring(0, fx_regs::SqHead), sq_head);
    env.read_reg(fx_regs::ring(0, fx_regs::CqTail), cq_tail);

    // Every beat in, then time for any old command to complete
    start = env.axi.cycle;
    while (env.mem.outstanding(fx_axi_mem::KindFetch) != 0 || env.mem.fetch_last_beat[0].size() == beats_before) begin
      env.cycles(1);
      if (env.axi.cycle - start > 5000) $fatal(1, "the held fetch never completed");
    end
    last_beat = env.mem.fetch_last_beat[0][$];
    offset = int'(longint'(handshake) - longint'(last_beat));
    env.cycles(400);
    what = $sformatf("%0d descriptors, enable handshake %0d cycles after the last R beat", n, offset);
    $display("trial: %s: %s, RING_STATUS 0x%0h SQ_HEAD %0d CQ_TAIL %0d, %0d old completions before the write, %0d after",
             what, ctrl[0] ? "taken" : "refused", status, sq_head, cq_tail, old_between(0, begin_cycle, handshake),
             old_between(0, handshake, '1));

    if (ctrl[0]) begin
      takes++;
      if (dispatched_open(0, tags, handshake, open_list) != 0)
        fx_report::error($sformatf("%s: enable taken while commands of the ring were dispatched and not completed:%s", what,
                                   open_list));
      if (status[2]) fx_report::error($sformatf("%s: ENABLE_REFUSED set after a taken enable", what));
      if (sq_head != 0 || cq_tail != 0)
        fx_report::error($sformatf("%s: SQ_HEAD %0d and CQ_TAIL %0d after a taken restart, expected 0 and 0", what,
                                   sq_head, cq_tail));
      // Old completions in the restarted ring would also land where the
      // next command's should, so that check is left out after them
      forget_ring(agent);
      agent.configuring = 0;
      if (old_between(0, handshake, '1, what) != 0) begin
        violations++;
        env.wait_idle();
      end else begin
        first_after_restart(agent, what);
      end
    end else begin
      refusals++;
      if (!status[2]) fx_report::error($sformatf("%s: enable refused without ENABLE_REFUSED", what));
      if (offset < 0)
        fx_report::error($sformatf("%s: enable refused before the fetch's last beat, when no command of the ring can have been dispatched",
                                   what));
      // A completion counts as written here once its write response has
      // had time to arrive
      if (old_between(0, begin_cycle, handshake - 8) == n)
        fx_report::error($sformatf("%s: enable refused after every command of the ring had written its completion", what));
      if (sq_head != n) fx_report::error($sformatf("%s: SQ_HEAD %0d after a refused enable, expected %0d", what, sq_head, n));

      // The old commands complete into the ring as it was
      agent.configuring = 0;
      env.wait_agents(100000);
      if (agent.written != n)
        fx_report::error($sformatf("%s: %0d of the %0d commands completed after a refused enable", what, agent.written, n));
      env.wait_idle();
      env.sb.replay();
    end
    restart_at_rest(agent);
  endtask

  // Trials until every offset from before the first beat to eight cycles
  // after the last has been hit, and a few far later
  task sweep(int unsigned n);
    int targets[$];
    int first = -(2 * int'(n)) - 3;
    int calibration;
    int missed[$];
    trial(n, 0, calibration);
    covered[n][calibration] = 1;
    for (int d = first; d <= 8; d++) targets.push_back(d);
    targets = {targets, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256, 320};
    foreach (targets[i]) begin
      int rel = calibration - targets[i];
      for (int attempt = 0; attempt < 3 && !covered[n].exists(targets[i]); attempt++) begin
        int got;
        trial(n, rel, got);
        covered[n][got] = 1;
        rel += got - targets[i];
      end
    end
    foreach (targets[i]) if (!covered[n].exists(targets[i])) missed.push_back(targets[i]);
    if (missed.size() != 0)
      fx_report::error($sformatf("%0d descriptors: the sweep never placed the enable at offsets %p", n, missed));
  endtask

  task body();
    fx_ring_agent agent = env.agents[0];
    int unsigned sizes[3] = '{1, 3, 8};
    env.builder.root_children_min = 4;
    env.builder.root_children_max = 4;
    env.build(Tree, 4);
    env.hand_in_built();
    env.mem.read_latency = 30;
    env.mem.read_jitter = 0;
    agent.sq_log = 4;
    agent.cq_log = 4;
    env.enable_rings(8'h01);
    foreach (sizes[i]) sweep(sizes[i]);
    $display("restart sweep: %0d enables taken, %0d refused, %0d taken restarts followed by an old completion", takes,
             refusals, violations);
  endtask
endclass
