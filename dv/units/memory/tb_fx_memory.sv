`timescale 1ns / 1ps
// Unit testbench of the memory unit
module tb_fx_memory;
  import fx_pkg::*;
  import fx_memory_tb_pkg::*;

  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned MinFills = 1500;
  localparam int unsigned MinFetchBeats = 2000;
  localparam int unsigned MinCompletions = 500;
  localparam int unsigned MinWritebacks = 300;
  localparam int unsigned BandwidthWindow = 4000;
  localparam real BandwidthTarget = 0.70;
  localparam int unsigned MinSpills = 20;
  localparam int unsigned MinRefills = 20;
  localparam int unsigned MinFrees = 1000;
  localparam int unsigned MinStackAllocs = 1000;
  localparam int unsigned ModeCycles = 1500;
  localparam int unsigned MinScanBeats = 1000;
  localparam int unsigned MinScanWrites = 150;

  logic clk;
  fx_memory_if bus (.clk(clk));

  memory_model memory;
  cache_driver cache;
  fe_driver frontend;
  alloc_driver alloc;
  scan_out_driver scan;
  bit running;
  bit bandwidth_window;
  longint unsigned bandwidth_cycles;
  longint unsigned bandwidth_beats;
  int unsigned node_error_pulses;
  int unsigned cpl_error_pulses;
  int unsigned fast_cpl_checks;
  int unsigned reset_checks;
  bit cpl_watch;
  logic [AxiIdWidth-1:0] cpl_watch_id;
  int unsigned refill_blocked_cycles;
  int unsigned partial_refills;
  int unsigned flush_spills;
  int unsigned parks;
  int unsigned threshold_spills;
  int unsigned threshold_refills;

  fx_memory u_dut (
    .clk                           (clk),
    .rst_n                         (bus.rst_n),
    .m_axi_awvalid                 (bus.m_axi_awvalid),
    .m_axi_awready                 (bus.m_axi_awready),
    .m_axi_awid                    (bus.m_axi_awid),
    .m_axi_awaddr                  (bus.m_axi_awaddr),
    .m_axi_awlen                   (bus.m_axi_awlen),
    .m_axi_awsize                  (bus.m_axi_awsize),
    .m_axi_awburst                 (bus.m_axi_awburst),
    .m_axi_awcache                 (bus.m_axi_awcache),
    .m_axi_awprot                  (bus.m_axi_awprot),
    .m_axi_wvalid                  (bus.m_axi_wvalid),
    .m_axi_wready                  (bus.m_axi_wready),
    .m_axi_wdata                   (bus.m_axi_wdata),
    .m_axi_wstrb                   (bus.m_axi_wstrb),
    .m_axi_wlast                   (bus.m_axi_wlast),
    .m_axi_bvalid                  (bus.m_axi_bvalid),
    .m_axi_bready                  (bus.m_axi_bready),
    .m_axi_bid                     (bus.m_axi_bid),
    .m_axi_bresp                   (bus.m_axi_bresp),
    .m_axi_arvalid                 (bus.m_axi_arvalid),
    .m_axi_arready                 (bus.m_axi_arready),
    .m_axi_arid                    (bus.m_axi_arid),
    .m_axi_araddr                  (bus.m_axi_araddr),
    .m_axi_arlen                   (bus.m_axi_arlen),
    .m_axi_arsize                  (bus.m_axi_arsize),
    .m_axi_arburst                 (bus.m_axi_arburst),
    .m_axi_arcache                 (bus.m_axi_arcache),
    .m_axi_arprot                  (bus.m_axi_arprot),
    .m_axi_rvalid                  (bus.m_axi_rvalid),
    .m_axi_rready                  (bus.m_axi_rready),
    .m_axi_rid                     (bus.m_axi_rid),
    .m_axi_rdata                   (bus.m_axi_rdata),
    .m_axi_rresp                   (bus.m_axi_rresp),
    .m_axi_rlast                   (bus.m_axi_rlast),
    .cache_mem_miss_valid          (bus.cache_mem_miss_valid),
    .cache_mem_miss                (bus.cache_mem_miss),
    .mem_cache_miss_ready          (bus.mem_cache_miss_ready),
    .mem_cache_fill_valid          (bus.mem_cache_fill_valid),
    .mem_cache_fill                (bus.mem_cache_fill),
    .cache_mem_fill_ready          (bus.cache_mem_fill_ready),
    .cache_mem_wb_valid            (bus.cache_mem_wb_valid),
    .cache_mem_wb                  (bus.cache_mem_wb),
    .mem_cache_wb_ready            (bus.mem_cache_wb_ready),
    .fe_mem_fetch_valid            (bus.fe_mem_fetch_valid),
    .fe_mem_fetch                  (bus.fe_mem_fetch),
    .mem_fe_fetch_ready            (bus.mem_fe_fetch_ready),
    .mem_fe_fetch_beat_valid       (bus.mem_fe_fetch_beat_valid),
    .mem_fe_fetch_beat             (bus.mem_fe_fetch_beat),
    .fe_mem_cpl_valid              (bus.fe_mem_cpl_valid),
    .fe_mem_cpl                    (bus.fe_mem_cpl),
    .mem_fe_cpl_ready              (bus.mem_fe_cpl_ready),
    .mem_fe_cpl_done_valid         (bus.mem_fe_cpl_done_valid),
    .mem_fe_cpl_done               (bus.mem_fe_cpl_done),
    .fe_cfg                        (bus.fe_cfg),
    .mem_fe_alloc_status           (bus.mem_fe_alloc_status),
    .fe_mem_bump_write_valid       (bus.fe_mem_bump_write_valid),
    .fe_mem_bump_write             (bus.fe_mem_bump_write),
    .mem_fe_fatal                  (bus.mem_fe_fatal),
    .mem_fe_idle                   (bus.mem_fe_idle),
    .upd_mem_reserve_valid         (bus.upd_mem_reserve_valid),
    .upd_mem_reserve_count         (bus.upd_mem_reserve_count),
    .mem_upd_reserve_ok            (bus.mem_upd_reserve_ok),
    .upd_mem_unreserve_valid       (bus.upd_mem_unreserve_valid),
    .upd_mem_unreserve_count       (bus.upd_mem_unreserve_count),
    .upd_mem_alloc_valid           (bus.upd_mem_alloc_valid),
    .mem_upd_alloc_ready           (bus.mem_upd_alloc_ready),
    .mem_upd_alloc_id              (bus.mem_upd_alloc_id),
    .fe_mem_stack_write_valid      (bus.fe_mem_stack_write_valid),
    .fe_mem_stack_write            (bus.fe_mem_stack_write),
    .fe_mem_flush_start            (bus.fe_mem_flush_start),
    .mem_fe_flush_busy             (bus.mem_fe_flush_busy),
    .mem_cache_inval_valid         (bus.mem_cache_inval_valid),
    .mem_cache_inval_id            (bus.mem_cache_inval_id),
    .cache_mem_inval_ready         (bus.cache_mem_inval_ready),
    .search_mem_pass_active        (bus.search_mem_pass_active),
    .search_mem_pass_tree          ('0),
    .upd_mem_free_tree             ('0),
    .upd_mem_free_valid            (bus.upd_mem_free_valid),
    .upd_mem_free_id               (bus.upd_mem_free_id),
    .mem_upd_free_ready            (bus.mem_upd_free_ready),
    .upd_mem_limbo_reserve_valid   (bus.upd_mem_limbo_reserve_valid),
    .upd_mem_limbo_reserve_count   (bus.upd_mem_limbo_reserve_count),
    .mem_upd_limbo_reserve_ok      (bus.mem_upd_limbo_reserve_ok),
    .upd_mem_limbo_unreserve_valid (bus.upd_mem_limbo_unreserve_valid),
    .upd_mem_limbo_unreserve_count (bus.upd_mem_limbo_unreserve_count),
    .mem_upd_pool_quiet            (bus.mem_upd_pool_quiet),
    .mem_disp_pool_free            (bus.mem_disp_pool_free),
    .mem_disp_pool_quiet           (bus.mem_disp_pool_quiet),
    .scan_mem_out_valid            (bus.scan_mem_out_valid),
    .scan_mem_out                  (bus.scan_mem_out),
    .mem_scan_out_ready            (bus.mem_scan_out_ready),
    .mem_scan_out_done_valid       (bus.mem_scan_out_done_valid),
    .mem_scan_out_done_error       (bus.mem_scan_out_done_error),
    .scan_mem_node_valid           (bus.scan_mem_node_valid),
    .scan_mem_node                 (bus.scan_mem_node),
    .mem_scan_node_ready           (bus.mem_scan_node_ready),
    .mem_scan_node_idle            (bus.mem_scan_node_idle),
    .scan_mem_reserve_valid        (bus.scan_mem_reserve_valid),
    .scan_mem_reserve_count        (bus.scan_mem_reserve_count),
    .mem_scan_reserve_ok           (bus.mem_scan_reserve_ok),
    .scan_mem_unreserve_valid      (bus.scan_mem_unreserve_valid),
    .scan_mem_unreserve_count      (bus.scan_mem_unreserve_count),
    .scan_mem_alloc_valid          (bus.scan_mem_alloc_valid),
    .mem_scan_alloc_ready          (bus.mem_scan_alloc_ready),
    .mem_scan_alloc_id             (bus.mem_scan_alloc_id)
  );

  assign bus.watch_push = u_dut.u_stack.push;
  assign bus.watch_push_id = u_dut.u_stack.limbo_stack_push_id;

  // 400 MHz
  initial begin
    clk = 0;
    forever #1.25 clk = !clk;
  end

  // Watchdog
  always @(posedge clk) begin
    tb_log::cycle++;
    if (tb_log::cycle > WatchdogCycles) $fatal(1, "watchdog: test did not finish");
  end

  // Manager outputs stay quiet through reset
  task automatic check_reset_ports();
    reset_checks++;
    if (bus.m_axi_awvalid !== 1'b0 || bus.m_axi_wvalid !== 1'b0 || bus.m_axi_arvalid !== 1'b0 ||
        bus.m_axi_rready !== 1'b0 || bus.m_axi_bready !== 1'b0) begin
      tb_log::fail("AXI valid or ready not low in reset");
    end
  endtask

  // Per-cycle models
  always @(posedge clk) begin
    if (running && bus.rst_n) begin
      if (bus.m_axi_arvalid && bus.m_axi_arready && bus.m_axi_arid < AxiIdFetchBase) begin
        cache.saw_read(bus.m_axi_arid);
      end
      if (bandwidth_window) begin
        bandwidth_cycles++;
        bandwidth_beats += (bus.m_axi_rvalid && bus.m_axi_rready);
      end
      node_error_pulses += bus.mem_fe_fatal.node_write_error;
      cpl_error_pulses += bus.mem_fe_fatal.cpl_write_error;
      if (bus.mem_fe_fatal.modify_read_error) tb_log::fail("modify read error pulse");

      // Reclaim events inside the unit
      if (u_dut.u_stack.refill_want && u_dut.u_stack.spilled_q != 0 &&
          u_dut.u_stack.spill_open_q != 0) begin
        refill_blocked_cycles++;
      end
      if (u_dut.u_stack.refill_take) begin
        partial_refills += !u_dut.u_stack.aligned;
        threshold_refills += u_dut.u_stack.aligned;
      end
      if (u_dut.u_stack.spill_take) begin
        flush_spills += u_dut.u_stack.flush_q;
        threshold_spills += !u_dut.u_stack.flush_q;
      end
      parks += u_dut.u_limbo.check_park;
      if (bus.mem_fe_idle && memory.busy()) begin
        tb_log::fail($sformatf("idle with AXI transactions open (%0d reads, %0d writes, %0d responses)",
                               memory.reads.size(), memory.writes.size(), memory.responses.size()));
      end

      // Completion handshake to AW in one cycle when the AW channel is free
      if (cpl_watch) begin
        fast_cpl_checks++;
        if (!bus.m_axi_awvalid || bus.m_axi_awid != cpl_watch_id) begin
          tb_log::fail("completion AW not valid one cycle after the handshake");
        end
      end
      cpl_watch = bus.fe_mem_cpl_valid && bus.mem_fe_cpl_ready && !bus.m_axi_awvalid;
      cpl_watch_id = AxiIdCplBase | AxiIdWidth'(bus.fe_mem_cpl.ring);

      memory.step();
      cache.step();
      frontend.step();
      alloc.step();
      scan.step();
    end
  end

  task automatic apply_reset(int unsigned cycles);
    running = 0;
    #0.3 bus.rst_n = 0;
    #0.1 check_reset_ports();
    memory.reset();
    cache.reset();
    frontend.reset();
    alloc.reset();
    scan.reset();
    cpl_watch = 0;
    repeat (cycles) begin
      @(posedge clk);
      #0.1 check_reset_ports();
    end
    @(negedge clk);
    bus.rst_n = 1;
    @(posedge clk);
    running = 1;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Stop new requests and wait until every request has its answer and the unit is idle
  task automatic drain(string phase);
    longint unsigned limit = tb_log::cycle + 20000;
    cache.enable = 0;
    frontend.enable = 0;
    alloc.enable = 0;
    scan.enable = 0;
    while ((cache.busy_slots() != 0 || frontend.busy() || memory.busy() || scan.busy() ||
            cache.scan_busy() || !bus.mem_fe_idle) && tb_log::cycle < limit) begin
      @(posedge clk);
    end
    if (!bus.mem_fe_idle || cache.busy_slots() != 0 || frontend.busy() || scan.busy() ||
        cache.scan_busy() || !bus.mem_scan_node_idle) begin
      tb_log::fail($sformatf("%s: did not drain (slots %0d, idle %0d %0d %0d %0d)", phase,
                             cache.busy_slots(), bus.mem_fe_idle, u_dut.read_idle,
                             u_dut.write_idle, u_dut.wbuf_idle));
    end
  endtask

  // Every written node in memory equals its newest write-back
  task automatic check_images(string phase);
    foreach (cache.reference[node]) begin
      if (memory.read_node(node) != cache.reference[node]) begin
        tb_log::fail($sformatf("%s: node %0d in memory differs from its newest write-back",
                               phase, node));
      end
    end
  endtask

  // Traffic mixes of the allocator driver
  task automatic alloc_mode(string mode);
    alloc.reserve_pct = 30;
    alloc.unreserve_pct = 15;
    case (mode)
      "free": begin
        alloc.free_pct = 60;
        alloc.limbo_reserve_pct = 25;
        alloc.alloc_pct = 5;
      end
      "alloc": begin
        alloc.free_pct = 3;
        alloc.limbo_reserve_pct = 3;
        alloc.alloc_pct = 60;
      end
      "free only": begin
        alloc.free_pct = 70;
        alloc.limbo_reserve_pct = 30;
        alloc.alloc_pct = 0;
        alloc.reserve_pct = 0;
      end
      "alloc only": begin
        alloc.free_pct = 0;
        alloc.limbo_reserve_pct = 0;
        alloc.alloc_pct = 70;
        alloc.unreserve_pct = 0;
      end
      default: begin
        alloc.free_pct = 0;
        alloc.limbo_reserve_pct = 0;
        alloc.alloc_pct = 40;
      end
    endcase
  endtask

  // Frees and allocations in turns, so the stack crosses its thresholds both ways
  task automatic reclaim_mix(int unsigned cycles);
    for (int unsigned done = 0; done < cycles; done += ModeCycles) begin
      alloc_mode((($urandom % 2) == 0) ? "free" : "alloc");
      run(ModeCycles);
    end
    alloc_mode("plain");
  endtask

  task automatic wait_for(string what, int unsigned cycles, ref bit flag);
    longint unsigned limit = tb_log::cycle + cycles;
    while (!flag && tb_log::cycle < limit) @(posedge clk);
    if (!flag) tb_log::fail($sformatf("timed out waiting for %s", what));
  endtask

  // Limbo drained and the model at rest, then the pool must balance
  task automatic settle(string phase);
    longint unsigned limit = tb_log::cycle + 20000;
    alloc.enable = 0;
    while ((alloc.limbo_mask.size() != 0 || !bus.mem_fe_idle) && tb_log::cycle < limit) begin
      @(posedge clk);
    end
    run(5);
    if (alloc.limbo_mask.size() != 0) tb_log::fail($sformatf("%s: limbo did not drain", phase));
    alloc.check_balance(phase);
  endtask

  // A refill must wait while the spill of the same lines has no response
  task automatic refill_wait_directed();
    fx_cfg_t cfg = bus.fe_cfg;
    bit flag;
    int unsigned spills;
    int unsigned blocked;
    longint unsigned limit;

    // Use up the never-used ids
    alloc_mode("alloc only");
    alloc.enable = 1;
    limit = tb_log::cycle + 30000;
    while (alloc.bump < alloc.pool_size && tb_log::cycle < limit) @(posedge clk);
    if (alloc.bump < alloc.pool_size) tb_log::fail("bump pointer did not reach the pool size");

    // Free until a spill goes out, and hold its response
    memory.hold_spill_responses = 1;
    spills = memory.spills;
    alloc_mode("free only");
    limit = tb_log::cycle + 30000;
    while (memory.spills == spills && tb_log::cycle < limit) @(posedge clk);
    if (memory.spills == spills) tb_log::fail("no spill while freeing");

    // Allocate until the refill of those lines is wanted, then keep it waiting
    alloc_mode("alloc only");
    blocked = refill_blocked_cycles;
    limit = tb_log::cycle + 30000;
    while (refill_blocked_cycles < blocked + 300 && tb_log::cycle < limit) @(posedge clk);
    if (refill_blocked_cycles < blocked + 300) tb_log::fail("refill never waited on its spill");
    if (bus.m_axi_arvalid && bus.m_axi_arid == AxiIdFreeList) tb_log::fail("refill issued early");

    // Release the response, the refill follows and allocation continues
    memory.hold_spill_responses = 0;
    limit = tb_log::cycle + 2000;
    while (u_dut.u_stack.refill_count_q == 0 && tb_log::cycle < limit) @(posedge clk);
    if (u_dut.u_stack.refill_count_q == 0) tb_log::fail("no refill after the spill response");
    run(2000);
    alloc_mode("plain");
    settle("refill wait");
  endtask

  // Flush, reset and restore the counters, then every stacked id comes back in order
  task automatic flush_restore();
    int unsigned saved[$];
    longint saved_bump;
    longint limit;
    bit on_chip_left;

    // A depth off a 32-id boundary makes the first refill after the restore a partial one
    limit = tb_log::cycle + 20000;
    while (alloc.stack.size() % 32 == 0 && tb_log::cycle < limit) begin
      int unsigned depth = alloc.stack.size();
      alloc_mode((depth != 0) ? "alloc only" : "free only");
      alloc.enable = 1;
      while (alloc.stack.size() == depth && tb_log::cycle < limit) @(posedge clk);
      settle("before flush");
    end
    if (alloc.stack.size() % 32 == 0) tb_log::fail("stack depth stayed on a group boundary");
    alloc_mode("plain");
    settle("before flush");
    alloc.flush_request = 1;
    run(3);
    limit = tb_log::cycle + 20000;
    while (bus.mem_fe_flush_busy && tb_log::cycle < limit) @(posedge clk);
    if (bus.mem_fe_flush_busy) tb_log::fail("flush did not finish");
    on_chip_left = (u_dut.u_stack.on_chip_q != 0);
    if (on_chip_left) tb_log::fail("ids left on chip after the flush");
    foreach (alloc.stack[position]) begin
      if (memory.free_list_word(position) != alloc.stack[position]) begin
        tb_log::fail($sformatf("free list position %0d holds %0d, expected %0d", position,
                               memory.free_list_word(position), alloc.stack[position]));
        break;
      end
    end
    drain("flush");

    // Reset drops the counters, software writes them back
    saved = alloc.stack;
    saved_bump = alloc.bump;
    apply_reset(4);
    alloc.pool_size = bus.fe_cfg.pool_size;
    alloc.stack = saved;
    foreach (saved[position]) alloc.stacked[saved[position]] = 1;
    alloc.bump_request = saved_bump;
    alloc.depth_request = saved.size();
    run(12);
    alloc.check_balance("restore");

    // Frees with no pass running land on chip while the partial refill of the old top is in flight
    alloc.passes = 0;
    alloc.inval_ready_pct = 100;
    alloc_mode("free only");
    alloc.enable = 1;
    run(300);
    alloc.passes = 1;
    alloc.inval_ready_pct = 60;

    // Allocate the whole stack back through refills from the region
    alloc_mode("alloc only");
    limit = tb_log::cycle + 60000;
    while (alloc.stack.size() != 0 && tb_log::cycle < limit) @(posedge clk);
    if (alloc.stack.size() != 0) tb_log::fail("stack did not come back after the restore");
    alloc_mode("plain");
    settle("after restore");
  endtask

  task automatic set_traffic(bit enable);
    cache.enable = enable;
    frontend.enable = enable;
    scan.enable = enable;
  endtask

  // Both engines reserve and allocate in the same cycles
  task automatic two_engines_directed();
    alloc.enable = 0;
    run(6);

    // The update engine's share leaves too little for the scan engine
    alloc.upd_reserve_request = alloc.available() - 5;
    alloc.scan_reserve_request = 10;
    run(2);
    if (alloc.scan_reserved != 0) tb_log::fail("scan reserve not refused after the update share");
    alloc.upd_unreserve_request = alloc.reserved;
    run(2);

    // Both fit, then both allocate in the same cycles until both run out
    alloc.upd_reserve_request = 2;
    alloc.scan_reserve_request = 3;
    run(2);
    if (alloc.scan_reserved != 3) tb_log::fail("scan reserve refused though both fit");
    repeat (8) begin
      alloc.both_alloc_request = 1;
      run(1);
    end
    run(2);
    if (alloc.scan_reserved != 0) tb_log::fail("scan allocations did not follow the update ones");

    // Everything back
    alloc.upd_unreserve_request = alloc.reserved;
    run(2);
    if (alloc.reserved != 0 || alloc.scan_reserved != 0) tb_log::fail("reservations left over");
    if (!bus.mem_upd_pool_quiet && alloc.limbo_mask.size() == 0) tb_log::fail("pool not quiet");
    last_node_directed();
    alloc.enable = 1;
  endtask

  // Both engines reserve around the last free node, in one cycle and in back-to-back cycles.
  // The model's answers are checked every cycle, and the counts here show that each case
  // reached the intended decision.
  task automatic last_node_directed();
    longint left = alloc.available();

    // Together they take exactly what is free, then nothing is left for either
    alloc.upd_reserve_request = left - 1;
    alloc.scan_reserve_request = 1;
    run(2);
    if (alloc.reserved != left - 1 || alloc.scan_reserved != 1) begin
      tb_log::fail("reserves of the last nodes in one cycle refused");
    end
    alloc.upd_reserve_request = 1;
    alloc.scan_reserve_request = 1;
    run(2);
    if (alloc.reserved != left - 1 || alloc.scan_reserved != 1) begin
      tb_log::fail("reserves granted with no node free");
    end
    alloc.upd_unreserve_request = alloc.reserved;
    alloc.scan_unreserve_request = alloc.scan_reserved;
    run(2);

    // The update engine takes the last node, so the scan engine's one is refused
    alloc.upd_reserve_request = left;
    alloc.scan_reserve_request = 1;
    run(2);
    if (alloc.reserved != left || alloc.scan_reserved != 0) begin
      tb_log::fail("scan reserve granted beside the update engine's last node");
    end

    // A return in the cycle of a reserve counts from the next cycle
    alloc.upd_unreserve_request = 1;
    alloc.scan_reserve_request = 1;
    run(2);
    if (alloc.scan_reserved != 0) tb_log::fail("scan reserve granted before a return counted");
    alloc.scan_reserve_request = 1;
    run(2);
    if (alloc.scan_reserved != 1) tb_log::fail("scan reserve after a return refused");
    alloc.upd_unreserve_request = alloc.reserved;
    alloc.scan_unreserve_request = alloc.scan_reserved;
    run(2);

    // Back to back, the first decision holds the last node
    alloc.upd_reserve_request = left;
    run(1);
    alloc.scan_reserve_request = 1;
    run(2);
    if (alloc.reserved != left || alloc.scan_reserved != 0) begin
      tb_log::fail("scan reserve granted a cycle after the update engine took the last node");
    end
    alloc.upd_unreserve_request = alloc.reserved;
    run(2);
    alloc.scan_reserve_request = left;
    run(1);
    alloc.upd_reserve_request = 1;
    run(2);
    if (alloc.scan_reserved != left || alloc.reserved != 0) begin
      tb_log::fail("reserve granted a cycle after the scan engine took the last node");
    end
    alloc.scan_unreserve_request = alloc.scan_reserved;
    run(2);
    if (alloc.reserved != 0 || alloc.scan_reserved != 0) tb_log::fail("reservations left over");
  endtask

  // The free count as the available count steps one node at a time across
  // the saturation point, and then across 27, the need of three INSERTs, down
  // by reserves and up by returns. The model checks the count in every cycle.
  task automatic free_directed();
    longint edges[2] = '{alloc.free_max(), 27};
    int unsigned at_before = alloc.free_at_edge;
    int unsigned below_before = alloc.free_below_edge;
    alloc.enable = 0;
    run(6);
    foreach (edges[e]) begin
      if (alloc.available() < edges[e] + 3) tb_log::fail("free count: pool too small");
      alloc.upd_reserve_request = alloc.available() - (edges[e] + 2);
      run(3);
      repeat (5) begin
        alloc.upd_reserve_request = 1;
        run(3);
      end
      if (alloc.available() != edges[e] - 3 ||
          longint'(bus.mem_disp_pool_free) != edges[e] - 3) begin
        tb_log::fail($sformatf("free count: %0d with %0d available", bus.mem_disp_pool_free,
                               alloc.available()));
      end
      repeat (5) begin
        alloc.upd_unreserve_request = 1;
        run(3);
      end
      if (longint'(bus.mem_disp_pool_free) != edges[e] + 2 && e != 0) begin
        tb_log::fail($sformatf("free count: %0d after the returns", bus.mem_disp_pool_free));
      end
      if (e == 0 && longint'(bus.mem_disp_pool_free) != alloc.free_max()) begin
        tb_log::fail($sformatf("free count: %0d after the returns, not saturated",
                               bus.mem_disp_pool_free));
      end
      alloc.upd_unreserve_request = alloc.reserved;
      run(3);
    end
    if (alloc.free_at_edge == at_before || alloc.free_below_edge == below_before) begin
      tb_log::fail("free count: the count never stood at or just below saturation");
    end
    $display("free count: saturates at %0d, %0d cycles at it and %0d just below",
             alloc.free_max(), alloc.free_at_edge - at_before,
             alloc.free_below_edge - below_before);
    alloc.enable = 1;
  endtask

  // Directed allocator sequence
  task automatic alloc_directed();
    fx_cfg_t cfg = bus.fe_cfg;
    alloc.enable = 0;
    cfg.pool_size = 100;
    bus.fe_cfg <= cfg;
    alloc.pool_size = 100;
    alloc.quiet = 3;
    run(4);
    if (bus.mem_fe_alloc_status.available != 100) tb_log::fail("available after pool size");
    bus.upd_mem_reserve_valid <= 1;
    bus.upd_mem_reserve_count <= 100;
    run(1);
    bus.upd_mem_reserve_count <= 1;
    run(1);
    bus.upd_mem_reserve_valid <= 0;
    bus.upd_mem_unreserve_valid <= 1;
    bus.upd_mem_unreserve_count <= 40;
    run(1);
    bus.upd_mem_unreserve_valid <= 0;
    bus.upd_mem_alloc_valid <= 1;
    run(3);
    bus.upd_mem_alloc_valid <= 0;
    run(2);
    bus.fe_mem_bump_write_valid <= 1;
    bus.fe_mem_bump_write <= 90;
    run(1);
    bus.fe_mem_bump_write_valid <= 0;
    run(4);
    // Bump past the pool size clamps the count at zero
    bus.fe_mem_bump_write_valid <= 1;
    bus.fe_mem_bump_write <= 200;
    run(1);
    bus.fe_mem_bump_write_valid <= 0;
    run(4);
    bus.fe_mem_bump_write_valid <= 1;
    bus.fe_mem_bump_write <= 10;
    run(1);
    bus.fe_mem_bump_write_valid <= 0;
    run(4);
    cfg.pool_size = 1000;
    bus.fe_cfg <= cfg;
    alloc.pool_size = 1000;
    alloc.quiet = 3;
    run(4);
    alloc.enable = 1;
  endtask

  initial begin
    fx_cfg_t cfg;
    real bandwidth;

    memory = new(bus);
    cache = new(bus, memory);
    frontend = new(bus, memory);
    alloc = new(bus, memory);
    scan = new(bus, memory);
    cache.pool = alloc;
    alloc.writer = cache;
    cache.scan_wb_pct = 4;
    running = 0;
    bandwidth_window = 0;
    bus.rst_n = 1;
    cfg.pool_base = AxiAddrWidth'(PoolBase);
    cfg.pool_size = 1 << 20;
    cfg.free_list_base = AxiAddrWidth'(FreeListBase);
    bus.fe_cfg = cfg;
    alloc.pool_size = cfg.pool_size;
    bus.fe_mem_bump_write = '0;
    bus.upd_mem_reserve_count = '0;
    bus.upd_mem_unreserve_count = '0;
    bus.fe_mem_stack_write = '0;
    bus.upd_mem_free_id = '0;
    bus.upd_mem_limbo_reserve_count = '0;
    bus.upd_mem_limbo_unreserve_count = '0;
    bus.scan_mem_reserve_count = '0;
    bus.scan_mem_unreserve_count = '0;

    // Error injection by node id
    memory.read_error_ids[5] = 1;
    memory.read_error_ids[17] = 1;
    memory.read_error_ids[30] = 1;
    memory.write_error_ids[9] = 1;
    memory.write_error_ids[40] = 1;

    apply_reset(5);
    alloc_directed();
    free_directed();
    two_engines_directed();

    // Refill held back by an unanswered spill, with cache traffic around it
    set_traffic(1);
    refill_wait_directed();

    // Random traffic with interleaving, backpressure and errors, frees and allocations in turns
    set_traffic(1);
    alloc.enable = 1;
    reclaim_mix(25000);
    drain("random");
    check_images("random");
    settle("random");

    // Flush, reset and restore of the free stack
    flush_restore();

    // Reset in the middle of traffic, then traffic again
    set_traffic(1);
    alloc.enable = 1;
    reclaim_mix(3000);
    apply_reset(4);
    alloc.pool_size = bus.fe_cfg.pool_size;
    set_traffic(1);
    alloc.enable = 1;
    reclaim_mix(12000);
    drain("after reset");
    check_images("after reset");
    settle("after reset");

    // Forwarding under pressure: a few nodes, many write-backs from both ports
    cache.node_range = 8;
    cache.wb_pct = 40;
    cache.scan_wb_pct = 30;
    cache.miss_pct = 50;
    cache.enable = 1;
    run(8000);
    drain("forwarding");
    check_images("forwarding");

    // Read bandwidth with every slot busy at 60 cycles of latency
    memory.latency = 60;
    memory.jitter = 0;
    memory.ar_ready_pct = 100;
    memory.r_valid_pct = 100;
    memory.region_errors = 0;
    cache.node_range = 1 << 16;
    cache.wb_pct = 0;
    cache.scan_wb_pct = 0;
    cache.miss_pct = 100;
    cache.fill_ready_pct = 100;
    cache.enable = 1;
    run(1000);
    bandwidth_window = 1;
    run(BandwidthWindow);
    bandwidth_window = 0;
    drain("bandwidth");
    bandwidth = real'(bandwidth_beats) / real'(bandwidth_cycles);
    $display("read bandwidth: %0d beats in %0d cycles, %.1f%% of the R channel, 32 slots, latency %0d",
             bandwidth_beats, bandwidth_cycles, 100.0 * bandwidth, memory.latency);
    if (bandwidth < BandwidthTarget) tb_log::fail("read bandwidth below 70%");

    // Totals
    if (node_error_pulses != memory.node_write_errors) begin
      tb_log::fail($sformatf("node write error pulses %0d, expected %0d", node_error_pulses,
                             memory.node_write_errors));
    end
    if (cpl_error_pulses != memory.cpl_write_errors) begin
      tb_log::fail($sformatf("completion write error pulses %0d, expected %0d", cpl_error_pulses,
                             memory.cpl_write_errors));
    end
    $display("fills %0d (forwarded %0d, with error %0d), write-backs %0d, node writes %0d",
             cache.fills_done, cache.forwarded, cache.error_fills, cache.writebacks,
             memory.node_writes);
    $display("fetch beats %0d (error %0d), completions %0d (error %0d), fast AW checks %0d",
             frontend.fetch_beats, frontend.fetch_errors, frontend.cpl_done, frontend.cpl_errors,
             fast_cpl_checks);
    $display("node write errors %0d, reserves %0d ok %0d refused, allocations %0d, reset checks %0d",
             node_error_pulses, alloc.reserves_ok, alloc.reserves_refused, alloc.allocs,
             reset_checks);
    $display("frees %0d, releases %0d, invalidations %0d (%0d with a write-back pending), parks %0d",
             alloc.frees, alloc.releases, alloc.invals, alloc.dead_invals, parks);
    $display("dead write-backs %0d, stack allocations %0d", cache.dead_writebacks,
             alloc.stack_allocs);
    $display("spills %0d (%0d at the threshold, %0d in flushes), refills %0d (%0d partial)",
             memory.spills, threshold_spills, flush_spills, memory.refills,
             partial_refills);
    $display("cycles with a refill waiting %0d, pool exhausted %0d, limbo full %0d",
             refill_blocked_cycles, alloc.exhausted_cycles, alloc.limbo_full_cycles);
    $display("limbo reserves %0d ok %0d refused", alloc.limbo_reserves_ok,
             alloc.limbo_reserves_refused);
    $display("scan beats %0d (%0d partial), done %0d (error %0d), scan node writes %0d (forwarded %0d)",
             scan.beats, scan.partial_beats, scan.done, scan.errors, cache.scan_writes,
             cache.scan_forwarded);
    $display("scan node invalidations %0d, stale write-backs dropped %0d", cache.scan_invals,
             cache.stale_drops);
    $display("scan reserves %0d ok %0d refused (%0d for the update share, %0d with both ok), scan allocations %0d",
             alloc.scan_reserves_ok, alloc.scan_reserves_refused, alloc.scan_refused_for_update,
             alloc.both_reserves_ok, alloc.scan_allocs);
    $display("cycles with both allocating %0d, pool quiet %0d of %0d cycles", alloc.both_alloc_cycles,
             alloc.quiet_cycles, alloc.quiet_checks);
    $display("free count saturated %0d and below saturation %0d cycles",
             alloc.free_saturated_cycles, alloc.free_exact_cycles);
    if (alloc.free_saturated_cycles == 0 || alloc.free_exact_cycles == 0) begin
      tb_log::fail("the free count never crossed saturation");
    end
    if (scan.beats < MinScanBeats || scan.done + scan.lost != scan.beats || scan.partial_beats == 0 ||
        scan.errors == 0 || memory.scan_write_errors != scan.errors ||
        cache.scan_writes < MinScanWrites || cache.scan_forwarded == 0 ||
        cache.scan_invals == 0 || cache.stale_drops == 0 ||
        alloc.scan_refused_for_update == 0 || alloc.both_reserves_ok == 0 ||
        alloc.scan_allocs == 0 || alloc.both_alloc_cycles == 0 || alloc.quiet_cycles == 0 ||
        alloc.quiet_cycles == alloc.quiet_checks) begin
      tb_log::fail("too few scan engine events or a scan event class never happened");
    end
    if (threshold_spills < MinSpills || threshold_refills < MinRefills || flush_spills == 0 ||
        partial_refills == 0 || alloc.frees < MinFrees || alloc.stack_allocs < MinStackAllocs ||
        alloc.dead_invals == 0 || parks == 0 || cache.dead_writebacks == 0 ||
        refill_blocked_cycles == 0 || alloc.exhausted_cycles == 0 ||
        alloc.limbo_reserves_refused == 0) begin
      tb_log::fail("too few reclaim events or a reclaim event class never happened");
    end
    if (cache.fills_done < MinFills || cache.forwarded == 0 || cache.error_fills == 0 ||
        cache.writebacks < MinWritebacks || frontend.fetch_beats < MinFetchBeats ||
        frontend.fetch_errors == 0 || frontend.cpl_done < MinCompletions ||
        frontend.cpl_errors == 0 || node_error_pulses == 0 || fast_cpl_checks == 0 ||
        alloc.allocs == 0 || alloc.reserves_refused == 0) begin
      tb_log::fail("too few transactions or an event class never happened");
    end
    if (tb_log::errors == 0) begin
      $display("PASSED tb_fx_memory");
    end else begin
      $display("FAILED tb_fx_memory with %0d errors", tb_log::errors);
    end
    $finish;
  end

endmodule
