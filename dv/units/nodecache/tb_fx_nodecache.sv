// Unit testbench of the node cache
module tb_fx_nodecache;
  import fx_pkg::*;
  import fx_nodecache_tb_pkg::*;

  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned DrainCycles = 20000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned PinCheckInterval = 16;
  localparam int unsigned InvalNodes = 12;
  localparam int unsigned PortWaitBound = 36;
  localparam int unsigned SaturatedCycles = 6000;

  logic clk;
  longint unsigned cycles;
  fx_nodecache_env env;

  fx_nodecache_tb_if tb_if (.clk(clk));

  fx_nodecache u_dut (
      .clk                          (clk),
      .rst_n                        (tb_if.rst_n),
      .search_cache_tree_read_valid (tb_if.search_cache_tree_read_valid),
      .search_cache_tree_read_tree  (tb_if.search_cache_tree_read_tree),
      .cache_search_tree_read       (tb_if.cache_search_tree_read),
      .search_cache_path_write_valid(tb_if.search_cache_path_write_valid),
      .search_cache_path_write      (tb_if.search_cache_path_write),
      .search_cache_req_valid       (tb_if.search_cache_req_valid),
      .search_cache_req             (tb_if.search_cache_req),
      .cache_search_req_ready       (tb_if.cache_search_req_ready),
      .cache_search_rsp_valid       (tb_if.cache_search_rsp_valid),
      .cache_search_rsp             (tb_if.cache_search_rsp),
      .cache_wake_valid             (tb_if.cache_wake_valid),
      .cache_wake                   (tb_if.cache_wake),
      .upd_cache_req_valid          (tb_if.upd_cache_req_valid),
      .upd_cache_req                (tb_if.upd_cache_req),
      .cache_upd_req_ready          (tb_if.cache_upd_req_ready),
      .cache_upd_rsp_valid          (tb_if.cache_upd_rsp_valid),
      .cache_upd_rsp                (tb_if.cache_upd_rsp),
      .upd_cache_tree_read_valid    (tb_if.upd_cache_tree_read_valid),
      .upd_cache_tree_read_tree     (tb_if.upd_cache_tree_read_tree),
      .cache_upd_tree_read          (tb_if.cache_upd_tree_read),
      .upd_cache_count_add_valid    (tb_if.upd_cache_count_add_valid),
      .upd_cache_count_add          (tb_if.upd_cache_count_add),
      .cache_upd_count_add_ready    (tb_if.cache_upd_count_add_ready),
      .upd_cache_write_valid        (tb_if.upd_cache_write_valid),
      .upd_cache_write              (tb_if.upd_cache_write),
      .cache_upd_write_ready        (tb_if.cache_upd_write_ready),
      .upd_cache_tree_update_valid  (tb_if.upd_cache_tree_update_valid),
      .upd_cache_tree_update        (tb_if.upd_cache_tree_update),
      .scan_cache_req_valid         (tb_if.scan_cache_req_valid),
      .scan_cache_req               (tb_if.scan_cache_req),
      .cache_scan_req_ready         (tb_if.cache_scan_req_ready),
      .cache_scan_rsp_valid         (tb_if.cache_scan_rsp_valid),
      .cache_scan_rsp               (tb_if.cache_scan_rsp),
      .scan_cache_tree_read_valid   (tb_if.scan_cache_tree_read_valid),
      .scan_cache_tree_read_tree    (tb_if.scan_cache_tree_read_tree),
      .cache_scan_tree_read         (tb_if.cache_scan_tree_read),
      .scan_cache_tree_update_valid (tb_if.scan_cache_tree_update_valid),
      .scan_cache_tree_update       (tb_if.scan_cache_tree_update),
      .fe_cache_tree_write_valid    (tb_if.fe_cache_tree_write_valid),
      .fe_cache_tree_sel            (tb_if.fe_cache_tree_sel),
      .fe_cache_tree_write          (tb_if.fe_cache_tree_write),
      .cache_fe_tree_read           (tb_if.cache_fe_tree_read),
      .fe_cache_flush_start         (tb_if.fe_cache_flush_start),
      .cache_fe_flush_busy          (tb_if.cache_fe_flush_busy),
      .cache_mem_miss_valid         (tb_if.cache_mem_miss_valid),
      .cache_mem_miss               (tb_if.cache_mem_miss),
      .mem_cache_miss_ready         (tb_if.mem_cache_miss_ready),
      .mem_cache_fill_valid         (tb_if.mem_cache_fill_valid),
      .mem_cache_fill               (tb_if.mem_cache_fill),
      .cache_mem_fill_ready         (tb_if.cache_mem_fill_ready),
      .cache_mem_wb_valid           (tb_if.cache_mem_wb_valid),
      .cache_mem_wb                 (tb_if.cache_mem_wb),
      .mem_cache_wb_ready           (tb_if.mem_cache_wb_ready),
      .mem_cache_inval_valid        (tb_if.mem_cache_inval_valid),
      .mem_cache_inval_id           (tb_if.mem_cache_inval_id),
      .cache_mem_inval_ready        (tb_if.cache_mem_inval_ready)
  );

  bind fx_nodecache fx_nodecache_checker u_checker (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .search_cache_req_valid      (search_cache_req_valid),
      .search_cache_req            (search_cache_req),
      .cache_search_req_ready      (cache_search_req_ready),
      .cache_search_rsp_valid      (cache_search_rsp_valid),
      .cache_search_rsp            (cache_search_rsp),
      .upd_cache_req_valid         (upd_cache_req_valid),
      .upd_cache_req               (upd_cache_req),
      .cache_upd_req_ready         (cache_upd_req_ready),
      .cache_upd_rsp_valid         (cache_upd_rsp_valid),
      .cache_upd_rsp               (cache_upd_rsp),
      .scan_cache_req_valid        (scan_cache_req_valid),
      .scan_cache_req              (scan_cache_req),
      .cache_scan_req_ready        (cache_scan_req_ready),
      .cache_scan_rsp_valid        (cache_scan_rsp_valid),
      .cache_scan_rsp              (cache_scan_rsp),
      .cache_wake_valid            (cache_wake_valid),
      .cache_wake                  (cache_wake),
      .upd_cache_tree_update_valid (upd_cache_tree_update_valid),
      .upd_cache_tree_update       (upd_cache_tree_update),
      .scan_cache_tree_update_valid(scan_cache_tree_update_valid),
      .scan_cache_tree_update      (scan_cache_tree_update),
      .cache_mem_miss_valid        (cache_mem_miss_valid),
      .cache_mem_miss              (cache_mem_miss),
      .mem_cache_miss_ready        (mem_cache_miss_ready),
      .cache_mem_wb_valid          (cache_mem_wb_valid),
      .cache_mem_wb                (cache_mem_wb),
      .mem_cache_wb_ready          (mem_cache_wb_ready),
      .mem_cache_inval_valid       (mem_cache_inval_valid),
      .mem_cache_inval_id          (mem_cache_inval_id),
      .cache_mem_inval_ready       (cache_mem_inval_ready),
      .upd_cache_count_add_valid   (upd_cache_count_add_valid),
      .cache_upd_count_add_ready   (cache_upd_count_add_ready),
      .cache_upd_count_add_done    (cache_upd_count_add_done),
      .slot_free_s0                (slot_free_s0),
      .mshr_valid                  (u_mshr.valid_q),
      .mshr_id                     (u_mshr.id_q),
      .line_pinned                 (u_tags.pinned_q)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $fatal(1, "watchdog: the test did not finish in %0d cycles", WatchdogCycles);
      end
    end
  end

  // Slot trace of one node, +trace_id=HEX
  bit [NodeIdWidth-1:0] trace_id;
  bit trace_on;
  initial trace_on = $value$plusargs("trace_id=%h", trace_id);

  always @(posedge clk) begin
    if (trace_on && tb_if.rst_n && u_dut.u_decide.op_valid_s1 && (u_dut.u_decide.op_id_s1 == trace_id)) begin
      $display("%0t trace %0h: kind %s hit %b way %0d mshr %b/%0d alloc %b victim %0d dirty %b",
               $time, trace_id, u_dut.u_decide.op_kind_s1.name(), u_dut.u_decide.hit,
               u_dut.u_decide.hit_way, u_dut.mshr_lookup_hit, u_dut.mshr_lookup_idx,
               u_dut.u_decide.do_alloc, u_dut.u_decide.victim_way, u_dut.u_decide.victim_dirty);
    end
    if (trace_on && tb_if.rst_n && u_dut.u_decide.victim_read_s1 &&
        (u_dut.u_decide.set_s1 == trace_id[SetIdxWidth-1:0])) begin
      $display("%0t trace %0h: victim read of %0h way %0d by %s of %0h", $time, trace_id, {
               u_dut.u_decide.row_tag[u_dut.u_decide.victim_source_way], u_dut.u_decide.set_s1},
               u_dut.u_decide.victim_source_way, u_dut.u_decide.op_kind_s1.name(),
               u_dut.u_decide.op_id_s1);
    end
    if (trace_on && tb_if.cache_mem_wb_valid && tb_if.mem_cache_wb_ready &&
        (tb_if.cache_mem_wb.id == trace_id)) begin
      $display("%0t trace %0h: write-back, %s the reference", $time, trace_id,
               (tb_if.cache_mem_wb.node === env.golden[trace_id]) ? "equal to" : "differs from");
    end
    if (trace_on && tb_if.upd_cache_count_add_valid && tb_if.cache_upd_count_add_ready &&
        (tb_if.upd_cache_count_add.id == trace_id)) begin
      $display("%0t trace %0h: count-add taken", $time, trace_id);
    end
    if (trace_on && tb_if.upd_cache_write_valid && tb_if.cache_upd_write_ready &&
        (tb_if.upd_cache_write.id == trace_id)) begin
      $display("%0t trace %0h: node write taken", $time, trace_id);
    end
    if (trace_on && tb_if.search_cache_req_valid && tb_if.cache_search_req_ready &&
        (tb_if.search_cache_req.id == trace_id)) begin
      $display("%0t trace %0h: read by %0d", $time, trace_id, tb_if.search_cache_req.requester);
    end
  end

  // A cycle where a port shows a request and none is taken is one where the
  // cache keeps the slot: an internal operation in the tag compare stage in
  // the next cycle, the empty slot behind a count-add read, or the hold-back
  // while a parked count-add or node write is released. A port passed over
  // for another is served before that one again, except that a latched update
  // read may pass a port that has waited fewer cycles than the wait limit, and
  // no port waits longer than the bound of the specification.
  localparam int unsigned PortWaitLimit = 32;
  int unsigned update_contended;
  int unsigned requests_passed_over;
  int unsigned port_wait[NumPorts];
  int unsigned longest_port_wait[NumPorts];
  bit owed[NumPorts][NumPorts];
  bit passed_q;
  always @(posedge clk) begin
    bit valid[NumPorts];
    bit accept[NumPorts];
    bit internal_s1;
    if (tb_if.rst_n) begin
      valid[PortUpdate] = tb_if.upd_cache_req_valid;
      valid[PortScan] = tb_if.scan_cache_req_valid;
      valid[PortSearch] = tb_if.search_cache_req_valid;
      accept[PortUpdate] = tb_if.upd_cache_req_valid && tb_if.cache_upd_req_ready;
      accept[PortScan] = tb_if.scan_cache_req_valid && tb_if.cache_scan_req_ready;
      accept[PortSearch] = tb_if.search_cache_req_valid && tb_if.cache_search_req_ready;
      internal_s1 = u_dut.u_decide.op_valid_s1 && !u_dut.u_decide.rsp_valid_s1;
      if (passed_q && !internal_s1) begin
        report("node request passed over for a slot that no internal operation took");
      end
      passed_q = (valid[PortUpdate] || valid[PortScan] || valid[PortSearch]) &&
          !(accept[PortUpdate] || accept[PortScan] || accept[PortSearch]) &&
          !u_dut.u_slot.bubble_s0 && !u_dut.u_slot.release_block;
      requests_passed_over += passed_q;
      if ((accept[PortUpdate] + accept[PortScan] + accept[PortSearch]) > 1) begin
        report("two node requests taken in one cycle");
      end
      for (int port = 0; port < NumPorts; port++) begin
        for (int other = 0; other < NumPorts; other++) begin
          if ((other != port) && owed[port][other] && valid[port] && accept[other] &&
              !(other == PortUpdate && tb_if.upd_cache_req.kind == AccessLatchedRead &&
                port_wait[port] < PortWaitLimit)) begin
            report($sformatf("port %0d served twice while port %0d waited", other, port));
          end
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        for (int other = 0; other < NumPorts; other++) begin
          if (!valid[port] || accept[port]) begin
            owed[port][other] = 1'b0;
          end else if (accept[other]) begin
            owed[port][other] = 1'b1;
          end
        end
        if (valid[port] && !accept[port]) begin
          port_wait[port]++;
          if (port_wait[port] == PortWaitBound + 1) begin
            report($sformatf("port %0d waited more than %0d cycles", port, PortWaitBound));
          end
        end else begin
          port_wait[port] = 0;
        end
        if (port_wait[port] > longest_port_wait[port]) begin
          longest_port_wait[port] = port_wait[port];
        end
      end
      update_contended += tb_if.upd_cache_req_valid &&
          (tb_if.scan_cache_req_valid || tb_if.search_cache_req_valid);
    end
  end

  // Requests retried because a count-add or node write of their node waited
  int unsigned behind_held;
  always @(posedge clk) begin
    if (tb_if.rst_n && u_dut.u_decide.op_valid_s1 && u_dut.u_decide.read_behind_s1) begin
      behind_held++;
    end
  end

  // Causes of RspRetry
  int unsigned retry_no_slot;
  int unsigned retry_no_way;
  int unsigned retry_victim_busy;
  always @(posedge clk) begin
    if (tb_if.rst_n && u_dut.u_decide.rsp_valid_s1 && (u_dut.u_decide.rsp_outcome_s1 == RspRetry)) begin
      if (!u_dut.mshr_free_valid) begin
        retry_no_slot++;
      end else if (!u_dut.u_decide.victim_valid) begin
        retry_no_way++;
      end else begin
        retry_victim_busy++;
      end
    end
  end

  // Pinned, young and held ways are never chosen as victims
  int unsigned victim_checks;
  always @(posedge clk) begin
    if (tb_if.rst_n && u_dut.u_decide.op_valid_s1 &&
        (u_dut.u_decide.do_alloc || u_dut.u_decide.do_write_install || u_dut.u_decide.do_evict)) begin
      victim_checks++;
      if (u_dut.u_decide.row_pinned[u_dut.u_decide.victim_way]) begin
        report($sformatf(
               "pinned way %0d of set %0d chosen as victim",
               u_dut.u_decide.victim_way,
               u_dut.u_decide.set_s1
               ));
      end
      if (u_dut.u_decide.row_held[u_dut.u_decide.victim_way] &&
          u_dut.u_decide.row_valid[u_dut.u_decide.victim_way]) begin
        report($sformatf(
               "held way %0d of set %0d chosen as victim",
               u_dut.u_decide.victim_way,
               u_dut.u_decide.set_s1
               ));
      end
      if (u_dut.u_decide.row_young[u_dut.u_decide.victim_way]) begin
        report($sformatf(
               "young way %0d of set %0d chosen as victim",
               u_dut.u_decide.victim_way,
               u_dut.u_decide.set_s1
               ));
      end
    end
  end

  // A pinned line holds a node of the top two levels of a pinned tree. The
  // check runs between edges so that the reference and the design agree on
  // which node writes have been taken.
  int unsigned pinned_seen;
  localparam int unsigned TagBits = NodeIdWidth - SetIdxWidth;
  localparam int unsigned AttrRowBits = CacheWays * (TreeIdWidth + LevelWidth);

  // Tag of a way, from the models of the five register file macros that hold
  // the tag, tree and level row of every set
  function automatic logic [TagBits-1:0] line_tag(int set, int way);
    logic [5*64-1:0] row;
    row = {
      u_dut.u_tags.u_ram.g_macros.g_row[0].g_col[4].g_m64.u_macro.mem[set],
      u_dut.u_tags.u_ram.g_macros.g_row[0].g_col[3].g_m64.u_macro.mem[set],
      u_dut.u_tags.u_ram.g_macros.g_row[0].g_col[2].g_m64.u_macro.mem[set],
      u_dut.u_tags.u_ram.g_macros.g_row[0].g_col[1].g_m64.u_macro.mem[set],
      u_dut.u_tags.u_ram.g_macros.g_row[0].g_col[0].g_m64.u_macro.mem[set]
    };
    return row[AttrRowBits+way*TagBits+:TagBits];
  endfunction

  always @(negedge clk) begin
    if (tb_if.rst_n && (env != null) && ((cycles % PinCheckInterval) == 0) && !env.write_valid &&
        !u_dut.u_slot.u_hold.write_hold_q) begin
      for (int set = 0; set < CacheSets; set++) begin
        for (int way = 0; way < CacheWays; way++) begin
          if (u_dut.u_tags.pinned_q[set][way]) begin
            bit [NodeIdWidth-1:0] id;
            fx_node_t node;
            pinned_seen++;
            id = {line_tag(set, way), SetIdxWidth'(set)};
            if (!u_dut.u_tags.valid_q[set][way] || !env.golden.exists(id)) begin
              report($sformatf("pinned way %0d of set %0d holds no known node", way, set));
            end else begin
              node = env.golden[id];
              if (!pin_rule(env.trees.entry[node.header.tree], node.header.level)) begin
                report($sformatf("node %0h is pinned against the pin rule", id));
              end
            end
          end
        end
      end
    end
  end

  task automatic wait_quiet(input string phase);
    int unsigned waited;
    waited = 0;
    while (!env.quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > DrainCycles) begin
        $fatal(1, "%s: traffic did not drain", phase);
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // Accesses by client 0 until one hits, with the first outcome. A fill
  // error leaves the line invalid, so the access is repeated after it.
  task automatic read_node(input bit [NodeIdWidth-1:0] id, output fx_node_rsp_e first);
    int unsigned tries;
    tries = 0;
    do begin
      @(negedge clk);
      env.client_id[0] = id;
      env.state[0] = ClientWant;
      while (env.state[0] != ClientIdle) begin
        @(negedge clk);
      end
      if (tries == 0) begin
        first = env.last_outcome[0];
      end
      tries++;
      if (tries > 64) begin
        $fatal(1, "read of node %0h did not hit", id);
      end
      env.last_error[0] = 1'b0;
    end while (env.last_outcome[0] != RspHit);
  endtask

  task automatic invalidate(input bit [NodeIdWidth-1:0] id);
    int unsigned waited;
    @(negedge clk);
    env.inval_valid = 1'b1;
    env.inval_id = id;
    waited = 0;
    while (env.inval_valid) begin
      @(negedge clk);
      waited++;
      if (waited > DrainCycles) begin
        $fatal(1, "invalidation of node %0h was not taken", id);
      end
    end
  endtask

  // Dirty lines from a node write or a count-add and clean lines from a read
  // are invalidated, and the next read must miss and return memory's image
  int unsigned held_by_miss;
  int unsigned held_by_writeback;

  task automatic check_invalidation(output int unsigned missed);
    bit [NodeIdWidth-1:0] chosen[$];
    int unsigned misses_before[$];
    fx_node_rsp_e first;
    missed = 0;
    for (int index = 0; index < InvalNodes; index++) begin
      chosen.push_back(env.hot_ids[index*5]);
      read_node(chosen[index], first);
    end
    // Changes are set between the sampling edge and the driving edge, so the
    // design and the reference see them in the same cycle
    for (int index = 0; index < InvalNodes; index++) begin
      @(posedge clk);
      #1;
      if (index % 3 == 0) begin
        env.write.id = chosen[index];
        env.write.node = random_node(TreeIdWidth'(pick(8)), random_level());
        env.write_valid = 1'b1;
      end else if (index % 3 == 1) begin
        env.count.id = chosen[index];
        env.count.entry = EntryIdxWidth'(pick(NodeEntries));
        env.count.delta = CountWidth'(1 + pick(100));
        env.count_valid = 1'b1;
      end
      while (env.write_valid || env.count_valid) begin
        @(negedge clk);
      end
    end
    wait_quiet("changes before invalidation");
    for (int index = 0; index < InvalNodes; index++) begin
      read_node(chosen[index], first);
      if (first != RspHit) begin
        report($sformatf("node %0h not resident before its invalidation", chosen[index]));
      end
    end
    for (int index = 0; index < InvalNodes; index++) begin
      misses_before.push_back(env.mem.misses_of.exists(chosen[index]
                              ) ? env.mem.misses_of[chosen[index]] : 0);
      invalidate(chosen[index]);
    end
    for (int index = 0; index < InvalNodes; index++) begin
      read_node(chosen[index], first);
      if (first == RspHit) begin
        report($sformatf("node %0h hit after its invalidation", chosen[index]));
      end else if (env.mem.misses_of[chosen[index]] > misses_before[index]) begin
        missed++;
      end else begin
        report($sformatf("node %0h was not fetched after its invalidation", chosen[index]));
      end
    end
    wait_quiet("reads after invalidation");

    // An invalidation waits for the open miss on its node
    for (int index = 0; index < 4; index++) begin
      bit [NodeIdWidth-1:0] id;
      int unsigned tries;
      id = env.ids[index];
      invalidate(id);
      @(negedge clk);
      env.client_id[0] = id;
      env.state[0] = ClientWant;
      tries = 0;
      while (env.state[0] != ClientParked) begin
        @(negedge clk);
        if (env.state[0] == ClientIdle) begin
          tries++;
          if (tries > 64) begin
            $fatal(1, "read of node %0h did not park", id);
          end
          env.state[0] = ClientWant;
        end
      end
      invalidate(id);
      wait_quiet("invalidation behind a miss");
      held_by_miss++;
    end

    // and for the write-back of its node that a flush has chosen
    for (int index = 0; index < 4; index++) begin
      @(posedge clk);
      #1;
      env.write.id = chosen[index];
      env.write.node = random_node(TreeIdWidth'(pick(8)), random_level());
      env.write_valid = 1'b1;
      while (env.write_valid) begin
        @(negedge clk);
      end
      wait_quiet("write before the flush");
      env.mem.wb_stall = 200;
      @(negedge clk);
      env.flush_pulse = 1'b1;
      while (!(tb_if.cache_mem_wb_valid && (tb_if.cache_mem_wb.id == chosen[index]))) begin
        @(negedge clk);
      end
      invalidate(chosen[index]);
      held_by_writeback++;
      while (tb_if.cache_fe_flush_busy) begin
        @(negedge clk);
      end
    end
    wait_quiet("invalidation behind a write-back");
  endtask

  task automatic run_flush(output int unsigned written);
    int unsigned start_count;
    int unsigned waited;
    start_count = env.mem.writebacks;
    @(negedge clk);
    env.flush_pulse = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 4) begin
        $fatal(1, "flush did not start");
      end
    end while (!tb_if.cache_fe_flush_busy);
    waited = 0;
    while (tb_if.cache_fe_flush_busy) begin
      @(negedge clk);
      waited++;
      if (waited > DrainCycles) begin
        $fatal(1, "flush did not finish");
      end
    end
    repeat (4) @(posedge clk);
    written = env.mem.writebacks - start_count;
  endtask

  int unsigned saturated_search_hits;
  int unsigned saturated_update_shown;
  int unsigned saturated_scan_shown;

  initial begin
    int unsigned search_hits_before;
    int unsigned flushed;
    int unsigned flushed_again;
    int unsigned mismatches;
    int unsigned inval_misses;
    bit enough;

    tb_if.rst_n = 1'b0;
    env = new(tb_if);
    env.drive();
    repeat (5) @(posedge clk);
    @(negedge clk);
    tb_if.rst_n = 1'b1;

    fork
      forever begin
        @(posedge clk);
        env.sample();
      end
      forever begin
        @(negedge clk);
        env.drive();
      end
    join_none

    // Tree setup, then random traffic
    repeat (16) @(posedge clk);
    env.tree_traffic_on = 1'b1;
    env.traffic_on = 1'b1;
    env.progress_on = 1'b1;
    repeat (RandomCycles) @(posedge clk);
    env.progress_on = 1'b0;
    env.traffic_on = 1'b0;
    env.tree_traffic_on = 1'b0;
    wait_quiet("random traffic");

    // Update and scan requesters read resident nodes back to back, with
    // count-adds and node writes at a high rate, while the search contexts
    // keep their random traffic. Latched update reads pass the search port
    // until it waits out its limit, so search gets at least one access per
    // wait bound.
    search_hits_before = env.port_hits[PortSearch];
    env.saturate = 1'b1;
    env.tree_traffic_on = 1'b1;
    env.traffic_on = 1'b1;
    env.progress_on = 1'b1;
    repeat (SaturatedCycles) begin
      @(posedge clk);
      saturated_update_shown += tb_if.upd_cache_req_valid;
      saturated_scan_shown += tb_if.scan_cache_req_valid;
    end
    env.progress_on = 1'b0;
    env.traffic_on = 1'b0;
    env.tree_traffic_on = 1'b0;
    env.saturate = 1'b0;
    wait_quiet("saturated ports");
    saturated_search_hits = env.port_hits[PortSearch] - search_hits_before;

    // Flush writes back every changed node, a second flush finds nothing
    run_flush(flushed);
    mismatches = env.compare_memory() + env.check_flushed();
    run_flush(flushed_again);
    if (flushed_again != 0) begin
      report($sformatf("second flush wrote back %0d nodes", flushed_again));
    end

    // Reads after the flush still return the reference nodes
    env.traffic_on = 1'b1;
    repeat (2000) @(posedge clk);
    env.traffic_on = 1'b0;
    wait_quiet("reads after flush");
    run_flush(flushed_again);
    void'(env.compare_memory());
    void'(env.check_flushed());

    // Invalidated lines, dirty or clean, miss and read the memory image
    check_invalidation(inval_misses);
    run_flush(flushed_again);
    void'(env.compare_memory());
    void'(env.check_flushed());

    $display("accepts %0d hits %0d parks %0d retries %0d wakes %0d (shared %0d, errors %0d)",
             env.accepts, env.hits, env.parks, env.retries, env.wakes, env.shared_wakes,
             env.wake_errors);
    $display("misses %0d fill errors %0d write-backs %0d flushed %0d", env.mem.misses,
             env.mem.fill_errors, env.mem.writebacks, flushed);
    $display(
        "count-adds %0d node writes %0d tree reads %0d path stores %0d refused %0d dropped %0d",
        env.count_adds, env.node_writes, env.tree_reads, env.trees.stores, env.trees.refusals,
        env.trees.collisions);
    $display("retries without a miss slot %0d without a way %0d behind a victim %0d",
             retry_no_slot, retry_no_way, retry_victim_busy);
    $display("victim checks %0d pinned line observations %0d", victim_checks, pinned_seen);
    $display("longest access %0d cycles with %0d parks and %0d retries", env.longest_wait,
             env.longest_parks, env.longest_retries);
    for (int port = 0; port < NumPorts; port++) begin
      port_e name;
      name = port_e'(port);
      $display("port %s hits %0d parks %0d tree reads %0d with a path %0d", name.name(),
               env.port_hits[port], env.port_parks[port], env.port_tree_reads[port],
               env.port_paths[port]);
    end
    $display("update requests contended %0d, requests passed over %0d, publishes %0d (%0d with an update)",
             update_contended, requests_passed_over, env.publishes, env.double_changes);
    for (int port = 0; port < NumPorts; port++) begin
      port_e name;
      name = port_e'(port);
      $display("port %s longest wait %0d cycles", name.name(), longest_port_wait[port]);
    end
    $display("saturated phase: search accesses %0d, update and scan shown %0d and %0d of %0d cycles",
             saturated_search_hits, saturated_update_shown, saturated_scan_shown, SaturatedCycles);
    $display("requests retried behind a held count-add or node write %0d", behind_held);
    $display(
        "write-back stalls %0d invalidations %0d (misses %0d, behind a miss %0d, behind a write-back %0d)",
        env.mem.wb_stalls, env.invals, inval_misses, held_by_miss, held_by_writeback);

    enough = (env.hits >= 2000) && (env.parks >= 200) && (env.mem.misses >= 100) &&
        (env.shared_wakes >= 20) && (env.mem.writebacks >= 20) && (flushed >= 1) &&
        (env.count_adds >= 50) && (env.node_writes >= 20) && (env.tree_reads >= 1000) &&
        (env.trees.stores >= 50) && (env.trees.refusals >= 50) && (pinned_seen > 0) &&
        (victim_checks >= 100) && (env.mem.fill_errors > 0) && (env.mem.wb_stalls >= 20) &&
        (env.invals >= InvalNodes + 8) && (inval_misses >= InvalNodes) && (held_by_miss == 4) &&
        (held_by_writeback == 4) && (update_contended >= 500) && (env.publishes >= 50) &&
        (env.double_changes >= 5) && (saturated_search_hits >= SaturatedCycles / PortWaitBound) &&
        (saturated_update_shown >= SaturatedCycles * 9 / 10) &&
        (saturated_scan_shown >= SaturatedCycles * 9 / 10) && (behind_held > 0);
    for (int port = 0; port < NumPorts; port++) begin
      enough &= (env.port_hits[port] >= 200) && (env.port_parks[port] >= 20) &&
          (env.port_tree_reads[port] >= 1000) && (env.port_paths[port] >= 10);
    end
    if (!enough) begin
      report("too few accesses or events for a meaningful run");
    end
    if ((tb_errors == 0) && (mismatches == 0) && enough) begin
      $display("PASSED tb_fx_nodecache after %0d cycles", cycles);
    end else begin
      $display("FAILED tb_fx_nodecache with %0d errors", tb_errors);
    end
    $finish;
  end

endmodule
