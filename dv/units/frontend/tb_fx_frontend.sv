// Unit testbench of the front end
module tb_fx_frontend;
  import fx_pkg::*;
  import tb_fx_frontend_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;

  logic clk;
  tb_fx_frontend_if vif (.clk(clk));

  fe_lite       lite;
  fe_model      model;
  fe_memory     memory;
  fe_dispatcher dispatcher;
  fe_software   software;

  int unsigned  min_ops = 3000;
  int unsigned  errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  fx_frontend u_dut (
      .clk                      (clk),
      .rst_n                    (vif.rst_n),
      .s_axil_awvalid           (vif.s_axil_awvalid),
      .s_axil_awready           (vif.s_axil_awready),
      .s_axil_awaddr            (vif.s_axil_awaddr),
      .s_axil_awprot            (vif.s_axil_awprot),
      .s_axil_wvalid            (vif.s_axil_wvalid),
      .s_axil_wready            (vif.s_axil_wready),
      .s_axil_wdata             (vif.s_axil_wdata),
      .s_axil_wstrb             (vif.s_axil_wstrb),
      .s_axil_bvalid            (vif.s_axil_bvalid),
      .s_axil_bready            (vif.s_axil_bready),
      .s_axil_bresp             (vif.s_axil_bresp),
      .s_axil_arvalid           (vif.s_axil_arvalid),
      .s_axil_arready           (vif.s_axil_arready),
      .s_axil_araddr            (vif.s_axil_araddr),
      .s_axil_arprot            (vif.s_axil_arprot),
      .s_axil_rvalid            (vif.s_axil_rvalid),
      .s_axil_rready            (vif.s_axil_rready),
      .s_axil_rdata             (vif.s_axil_rdata),
      .s_axil_rresp             (vif.s_axil_rresp),
      .irq                      (vif.irq),
      .fe_disp_op_valid         (vif.fe_disp_op_valid),
      .fe_disp_op               (vif.fe_disp_op),
      .disp_fe_op_ready         (vif.disp_fe_op_ready),
      .disp_fe_retire_valid     (vif.disp_fe_retire_valid),
      .disp_fe_retire           (vif.disp_fe_retire),
      .fe_disp_retire_ready     (vif.fe_disp_retire_ready),
      .fe_disp_halt             (vif.fe_disp_halt),
      .disp_fe_idle             (vif.disp_fe_idle),
      .fe_disp_csn_tree         (vif.fe_disp_csn_tree),
      .disp_fe_csn              (vif.disp_fe_csn),
      .fe_cache_tree_write_valid(vif.fe_cache_tree_write_valid),
      .fe_cache_tree_sel        (vif.fe_cache_tree_sel),
      .fe_cache_tree_write      (vif.fe_cache_tree_write),
      .cache_fe_tree_read       (vif.cache_fe_tree_read),
      .fe_cache_flush_start     (vif.fe_cache_flush_start),
      .cache_fe_flush_busy      (vif.cache_fe_flush_busy),
      .mem_fe_flush_busy        (vif.mem_fe_flush_busy),
      .fe_mem_stack_write_valid (vif.fe_mem_stack_write_valid),
      .fe_mem_stack_write       (vif.fe_mem_stack_write),
      .fe_mem_fetch_valid       (vif.fe_mem_fetch_valid),
      .fe_mem_fetch             (vif.fe_mem_fetch),
      .mem_fe_fetch_ready       (vif.mem_fe_fetch_ready),
      .mem_fe_fetch_beat_valid  (vif.mem_fe_fetch_beat_valid),
      .mem_fe_fetch_beat        (vif.mem_fe_fetch_beat),
      .fe_mem_cpl_valid         (vif.fe_mem_cpl_valid),
      .fe_mem_cpl               (vif.fe_mem_cpl),
      .mem_fe_cpl_ready         (vif.mem_fe_cpl_ready),
      .mem_fe_cpl_done_valid    (vif.mem_fe_cpl_done_valid),
      .mem_fe_cpl_done          (vif.mem_fe_cpl_done),
      .fe_cfg                   (vif.fe_cfg),
      .mem_fe_alloc_status      (vif.mem_fe_alloc_status),
      .fe_mem_bump_write_valid  (vif.fe_mem_bump_write_valid),
      .fe_mem_bump_write        (vif.fe_mem_bump_write),
      .mem_fe_fatal             (vif.mem_fe_fatal),
      .mem_fe_idle              (vif.mem_fe_idle),
      .search_fe_tree_fault     (vif.search_fe_tree_fault)
  );

  // Tree table, CSNs, flush and allocator of the other units
  fx_tree_entry_t tree_table[NumTrees];
  int unsigned tree_writes;
  fx_tree_write_t last_tree_write;
  int unsigned bump_writes;
  int unsigned flush_starts;
  int unsigned flush_left;

  function automatic bit [31:0] csn_of(int tree);
    return 32'h0101_0101 * (tree + 1) + 32'h77;
  endfunction

  initial begin
    for (int tree = 0; tree < NumTrees; tree++) begin
      tree_table[tree] = '0;
      tree_table[tree].root = NodeNone;
      tree_table[tree].pin = 1'b1;
      tree_table[tree].version = 16'(tree * 3);
    end
  end

  always @(posedge clk) begin
    vif.cache_fe_tree_read <= tree_table[vif.fe_cache_tree_sel];
    vif.disp_fe_csn <= csn_of(int'(vif.fe_disp_csn_tree));
    if (vif.fe_cache_tree_write_valid) begin
      tree_writes++;
      last_tree_write = vif.fe_cache_tree_write;
      tree_table[vif.fe_cache_tree_sel].root <= vif.fe_cache_tree_write.root;
      tree_table[vif.fe_cache_tree_sel].height <= vif.fe_cache_tree_write.height;
      tree_table[vif.fe_cache_tree_sel].pin <= vif.fe_cache_tree_write.pin;
      tree_table[vif.fe_cache_tree_sel].version <= tree_table[vif.fe_cache_tree_sel].version + 1;
    end
    if (vif.fe_mem_bump_write_valid) begin
      bump_writes++;
      vif.mem_fe_alloc_status.bump <= vif.fe_mem_bump_write;
    end
    if (vif.fe_mem_stack_write_valid) begin
      vif.mem_fe_alloc_status.stack_depth <= vif.fe_mem_stack_write;
    end
    if (vif.fe_cache_flush_start) begin
      flush_starts++;
      flush_left = 6;
    end else if (flush_left != 0) begin
      flush_left--;
    end
    // The memory unit's spill outlasts the cache's write-back walk
    vif.cache_fe_flush_busy <= flush_left > 2;
    vif.mem_fe_flush_busy   <= flush_left != 0;
  end

  // Agents, sampled at the edge and driven between edges
  initial begin
    wait (memory != null && dispatcher != null);
    forever begin
      @(posedge clk);
      if (vif.rst_n) begin
        memory.sample();
        dispatcher.sample();
      end
      @(negedge clk);
      memory.drive();
      dispatcher.drive();
    end
  end

  initial begin
    wait (vif.cycle == WatchdogCycles);
    $fatal(1, "watchdog: %0d cycles without finishing", WatchdogCycles);
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Reset and the first access after it
  task automatic reset_test();
    vif.rst_n = 1'b0;
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_wvalid = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_bready = 1'b0;
    vif.s_axil_rready = 1'b0;
    vif.s_axil_awprot = '0;
    vif.s_axil_arprot = '0;
    vif.s_axil_awaddr = '0;
    vif.s_axil_araddr = '0;
    vif.s_axil_wdata = '0;
    vif.s_axil_wstrb = '0;
    vif.mem_fe_fatal = '0;
    vif.search_fe_tree_fault = 1'b0;
    vif.mem_fe_alloc_status.bump = 32'd100;
    vif.mem_fe_alloc_status.available = 32'd12345;
    vif.mem_fe_alloc_status.stack_depth = 32'd678;
    vif.mem_fe_alloc_status.limbo_count = 7'd9;
    repeat (5) begin
      @(posedge clk);
      // Access offered during reset must not be taken
      vif.s_axil_awvalid = 1'b1;
      vif.s_axil_wvalid  = 1'b1;
      vif.s_axil_arvalid = 1'b1;
      vif.s_axil_awaddr  = RegIntEnable;
      vif.s_axil_wdata   = 32'h0001_0003;
      vif.s_axil_wstrb   = 4'hf;
      vif.s_axil_araddr  = RegId;
      #1;
      if (vif.s_axil_awready || vif.s_axil_wready || vif.s_axil_arready || vif.s_axil_bvalid ||
          vif.s_axil_rvalid) begin
        fail("register port active in reset");
      end
    end
    // Release just after an edge, as the reset synchronizer does
    @(posedge clk);
    #1 vif.rst_n = 1'b1;
    @(posedge clk);
    if (!(vif.s_axil_awready && vif.s_axil_wready && vif.s_axil_arready)) begin
      fail("access not taken in the first cycle after reset");
    end
    @(negedge clk);
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_wvalid  = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_bready  = 1'b1;
    vif.s_axil_rready  = 1'b1;
    @(posedge clk);
    if (!vif.s_axil_bvalid || !vif.s_axil_rvalid || vif.s_axil_rdata != 32'h4658_0001) begin
      fail("first access after reset not answered");
    end
    @(negedge clk);
    vif.s_axil_bready = 1'b0;
    vif.s_axil_rready = 1'b0;
    lite.expect_read(RegIntEnable, 32'h0001_0003, "INT_ENABLE after first write");
  endtask

  // Register map
  task automatic register_test();
    bit [31:0] data;
    lite.expect_read(RegId, 32'h4658_0001, "ID");
    lite.expect_read(RegCtrl, 0, "CTRL");
    lite.expect_read(RegStatus, 32'h1, "STATUS idle");
    lite.expect_read(RegFatalCause, 0, "FATAL_CAUSE");
    lite.write(RegIntEnable, 32'hffff_ffff);
    lite.expect_read(RegIntEnable, 32'h0001_ffff, "INT_ENABLE");
    lite.write(RegIntEnable, 32'h0, 4'b0010);
    lite.expect_read(RegIntEnable, 32'h0001_00ff, "INT_ENABLE strobe");
    lite.write(RegIntEnable, 32'h0);
    lite.write(RegPoolBaseLo, 32'hffff_ffff);
    lite.expect_read(RegPoolBaseLo, 32'hffff_fe00, "POOL_BASE_LO");
    lite.write(RegPoolBaseHi, 32'h1234_abcd);
    lite.expect_read(RegPoolBaseHi, 32'h0000_abcd, "POOL_BASE_HI");
    lite.write(RegPoolSize, 32'h0400_0000);
    lite.write(RegFreeListBaseLo, 32'h1234_56ff);
    lite.expect_read(RegFreeListBaseLo, 32'h1234_5680, "FREE_LIST_BASE_LO");
    lite.write(RegFreeListBaseHi, 32'h0000_0042);
    lite.write(RegPoolBaseLo, 32'h00aa_0000, 4'b0100);
    lite.expect_read(RegPoolBaseLo, 32'hffaa_fe00, "POOL_BASE_LO strobe");
    if (vif.fe_cfg.pool_base !== 48'habcd_ffaa_fe00 || vif.fe_cfg.pool_size !== 32'h0400_0000 ||
        vif.fe_cfg.free_list_base !== 48'h0042_1234_5680) begin
      fail($sformatf("fe_cfg %h", vif.fe_cfg));
    end
    lite.expect_read(RegAvailable, 32'd12345, "AVAILABLE");
    lite.expect_read(RegStackDepth, 32'd678, "STACK_DEPTH");
    lite.expect_read(RegLimboCount, 32'd9, "LIMBO_COUNT");
    begin
      bit [11:0] holes[9] = '{
          12'h018,
          12'h01c,
          12'h044,
          12'h05c,
          12'h074,
          12'h0fc,
          12'h300,
          12'h7fc,
          12'hffc
      };
      foreach (holes[i]) begin
        lite.write(holes[i], 32'hdead_beef);
        lite.expect_read(holes[i], 0, "unmapped");
      end
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      lite.write(ring_reg(ring, RingSqBaseLo), 32'hffff_ffff);
      lite.expect_read(ring_reg(ring, RingSqBaseLo), 32'hffff_ffc0, "SQ_BASE_LO");
      lite.write(ring_reg(ring, RingCqBaseLo), 32'hffff_ffff);
      lite.expect_read(ring_reg(ring, RingCqBaseLo), 32'hffff_ffe0, "CQ_BASE_LO");
      lite.write(ring_reg(ring, RingSqBaseHi), 32'h5555_abcd, 4'b0010);
      lite.expect_read(ring_reg(ring, RingSqBaseHi), 32'h0000_ab00, "SQ_BASE_HI strobe");
      lite.write(ring_reg(ring, RingCqBaseHi), 32'h0000_1234 + ring);
      lite.expect_read(ring_reg(ring, RingCqBaseHi), 32'h0000_1234 + ring, "CQ_BASE_HI");
      lite.expect_read(ring_reg(ring, RingSqHead), 0, "SQ_HEAD");
      lite.expect_read(ring_reg(ring, RingCqTail), 0, "CQ_TAIL");
      lite.expect_read(ring_reg(ring, RingStatus), 0, "RING_STATUS");
      lite.expect_read(ring_reg(ring, RingCtrl), 0, "RING_CTRL");
      lite.write(ring_reg(ring, RingSqHead), 32'h5);
      lite.expect_read(ring_reg(ring, RingSqHead), 0, "SQ_HEAD read only");
    end
    lite.expect_read(ring_reg(0, 12'h30), 0, "ring hole");

    // Tree table registers
    lite.write(RegTreeSel, 32'd5);
    if (vif.fe_cache_tree_sel !== 6'd5 || vif.fe_disp_csn_tree !== 6'd5) fail("TREE_SEL port");
    lite.expect_read(RegTreeSel, 5, "TREE_SEL");
    lite.expect_read(RegTreeRoot, 32'hffff_ffff, "TREE_ROOT");
    lite.expect_read(RegTreeInfo, {16'd15, 7'd0, 1'b1, 8'd0}, "TREE_INFO");
    lite.expect_read(RegTreeCsn, csn_of(5), "TREE_CSN");
    lite.write(RegTreeRoot, 32'h0000_1234);
    lite.write(RegTreeInfo, 32'h0000_0003);
    lite.write(RegTreeCmd, 32'h1);
    idle_cycles(2);
    if (tree_writes != 1 || last_tree_write.root !== 32'h1234 || last_tree_write.height !== 4'd3 ||
        last_tree_write.pin !== 1'b0) begin
      fail("TREE_CMD write");
    end
    lite.expect_read(RegTreeRoot, 32'h1234, "TREE_ROOT after TREE_CMD");
    lite.expect_read(RegTreeInfo, {16'd16, 7'd0, 1'b0, 4'd0, 4'd3}, "TREE_INFO after TREE_CMD");
    lite.write(RegTreeSel, 32'd63);
    lite.expect_read(RegTreeCsn, csn_of(63), "TREE_CSN 63");

    // Bump, flush and rejected writes
    lite.write(RegBump, 32'h0000_0555);
    idle_cycles(2);
    if (bump_writes != 1) fail("BUMP write not passed on");
    lite.expect_read(RegBump, 32'h555, "BUMP");
    lite.write(RegCtrl, 32'h2);
    idle_cycles(2);
    if (flush_starts != 1) fail("flush not started");
    lite.expect_read(RegCtrl, 32'h2, "CTRL.FLUSH busy");
    lite.expect_read(RegStatus, 32'h4, "STATUS flush busy");
    idle_cycles(10);
    lite.expect_read(RegStatus, 32'h1, "STATUS after flush");
    dispatcher.force_busy = 1;
    idle_cycles(2);
    lite.expect_read(RegStatus, 32'h0, "STATUS busy");
    lite.write(RegTreeCmd, 32'h1);
    lite.write(RegBump, 32'h7);
    lite.write(RegCtrl, 32'h2);
    idle_cycles(2);
    if (tree_writes != 1 || bump_writes != 1 || flush_starts != 1) fail("write taken while busy");
    lite.expect_read(RegStatus, 32'h8, "REG_REJECT");
    lite.write(RegStatus, 32'h8);

    // Pool and free-list registers keep their values when written while busy
    begin
      bit [11:0] pool_regs[5] = '{
          RegPoolBaseLo,
          RegPoolBaseHi,
          RegPoolSize,
          RegFreeListBaseLo,
          RegFreeListBaseHi
      };
      bit [31:0] pool_values[5] = '{
          32'hffaa_fe00,
          32'h0000_abcd,
          32'h0400_0000,
          32'h1234_5680,
          32'h0000_0042
      };
      foreach (pool_regs[i]) begin
        lite.write(pool_regs[i], 32'h0000_0200);
        lite.expect_read(RegStatus, 32'h8, "REG_REJECT after a pool register write");
        lite.expect_read(pool_regs[i], pool_values[i], "pool register kept while busy");
        lite.write(RegStatus, 32'h8);
      end
      if (vif.fe_cfg.pool_base !== 48'habcd_ffaa_fe00 || vif.fe_cfg.pool_size !== 32'h0400_0000 ||
          vif.fe_cfg.free_list_base !== 48'h0042_1234_5680) begin
        fail($sformatf("fe_cfg changed by writes while busy: %h", vif.fe_cfg));
      end
    end
    lite.write(RegTreeCmd, 32'h1);
    lite.expect_read(RegStatus, 32'h8, "REG_REJECT");
    dispatcher.force_busy = 0;
    idle_cycles(2);
    lite.expect_read(RegStatus, 32'h9, "REG_REJECT sticky");
    lite.write(RegStatus, 32'h0);
    lite.expect_read(RegStatus, 32'h9, "REG_REJECT write 0");
    lite.write(RegStatus, 32'h8);
    lite.expect_read(RegStatus, 32'h1, "REG_REJECT cleared");
  endtask

  // STATUS.TREE_FAULT model: a pulse sets it, a write of 1 to bit 4 with
  // byte 0 strobed clears it, and a pulse in the cycle of a clear wins
  bit tree_fault_model;
  bit tree_fault_random;
  int unsigned tree_fault_pulses;

  function automatic void tree_fault_step(bit pulse, bit write, bit [31:0] data, bit [3:0] strb);
    if (pulse) tree_fault_model = 1'b1;
    else if (write && strb[0] && data[4]) tree_fault_model = 1'b0;
  endfunction

  // Random pulses while traffic runs
  always @(negedge clk) begin
    if (tree_fault_random) begin
      vif.search_fe_tree_fault = ($urandom_range(499) == 0);
      if (vif.search_fe_tree_fault) tree_fault_pulses++;
    end
  end

  task automatic tree_fault_pulse();
    @(negedge clk);
    vif.search_fe_tree_fault = 1'b1;
    @(negedge clk);
    vif.search_fe_tree_fault = 1'b0;
    tree_fault_step(1'b1, 1'b0, '0, '0);
  endtask

  task automatic status_write(bit [31:0] data, bit [3:0] strb = 4'hf);
    lite.write(RegStatus, data, strb);
    tree_fault_step(1'b0, 1'b1, data, strb);
  endtask

  // A STATUS write with a fault pulse one cycle before it, in its cycle or
  // one cycle after it
  task automatic status_write_with_fault(bit [31:0] data, int offset);
    if (offset < 0) begin
      @(negedge clk);
      vif.search_fe_tree_fault = 1'b1;
      tree_fault_step(1'b1, 1'b0, '0, '0);
    end
    @(negedge clk);
    vif.search_fe_tree_fault = (offset == 0);
    vif.s_axil_awvalid = 1'b1;
    vif.s_axil_awaddr = RegStatus;
    vif.s_axil_wvalid = 1'b1;
    vif.s_axil_wdata = data;
    vif.s_axil_wstrb = 4'hf;
    vif.s_axil_bready = 1'b1;
    @(posedge clk);
    if (!vif.s_axil_awready) fail("STATUS write not taken in its first cycle");
    tree_fault_step(offset == 0, 1'b1, data, 4'hf);
    @(negedge clk);
    vif.search_fe_tree_fault = (offset > 0);
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_wvalid = 1'b0;
    @(posedge clk);
    if (!vif.s_axil_bvalid) fail("STATUS write not answered");
    tree_fault_step(offset > 0, 1'b0, '0, '0);
    @(negedge clk);
    vif.search_fe_tree_fault = 1'b0;
    vif.s_axil_bready = 1'b0;
  endtask

  task automatic expect_tree_fault(string what);
    lite.expect_read(RegStatus, {27'd0, tree_fault_model, 4'd0}, what, 32'h10);
  endtask

  task automatic set_reg_reject();
    dispatcher.force_busy = 1;
    idle_cycles(2);
    lite.write(RegTreeCmd, 32'h1);
    dispatcher.force_busy = 0;
    idle_cycles(2);
  endtask

  // STATUS.TREE_FAULT against REG_REJECT and the STATUS write
  task automatic tree_fault_test();
    int unsigned tree_writes_before = tree_writes;
    tree_fault_model = 1'b0;
    lite.expect_read(RegStatus, 32'h01, "TREE_FAULT clear after reset");
    tree_fault_pulse();
    lite.expect_read(RegStatus, 32'h11, "TREE_FAULT set");
    idle_cycles(50);
    lite.expect_read(RegStatus, 32'h11, "TREE_FAULT sticky");
    status_write(32'h0);
    lite.expect_read(RegStatus, 32'h11, "TREE_FAULT write 0");
    status_write(32'hffff_ffe7);
    lite.expect_read(RegStatus, 32'h11, "STATUS read-only bits");
    status_write(32'h10, 4'b1110);
    lite.expect_read(RegStatus, 32'h11, "TREE_FAULT write without byte 0");
    tree_fault_pulse();
    lite.expect_read(RegStatus, 32'h11, "TREE_FAULT second pulse");

    // Each sticky bit is cleared only by its own bit
    set_reg_reject();
    lite.expect_read(RegStatus, 32'h19, "REG_REJECT and TREE_FAULT");
    status_write(32'h08);
    lite.expect_read(RegStatus, 32'h11, "REG_REJECT clear leaves TREE_FAULT");
    set_reg_reject();
    lite.expect_read(RegStatus, 32'h19, "REG_REJECT set again");
    status_write(32'h10);
    lite.expect_read(RegStatus, 32'h09, "TREE_FAULT clear leaves REG_REJECT");
    tree_fault_pulse();
    status_write(32'h18);
    lite.expect_read(RegStatus, 32'h01, "both cleared");
    status_write(32'h10);
    lite.expect_read(RegStatus, 32'h01, "clear of a clear bit");
    if (tree_writes != tree_writes_before) fail("rejected TREE_CMD was taken");

    // A pulse before, in and after the cycle of a clear
    for (int offset = -1; offset <= 1; offset++) begin
      tree_fault_pulse();
      status_write_with_fault(32'h10, offset);
      idle_cycles(2);
      expect_tree_fault($sformatf("TREE_FAULT with a pulse %0d cycles from its clear", offset));
      if (tree_fault_model != (offset >= 0)) fail("tree fault model");
    end
    status_write(32'h10);
    status_write_with_fault(32'h10, 0);
    expect_tree_fault("TREE_FAULT set and cleared in one cycle from clear");
    status_write_with_fault(32'h0, 0);
    expect_tree_fault("TREE_FAULT pulse with a write of 0");
    status_write(32'h10);
    lite.expect_read(RegStatus, 32'h01, "TREE_FAULT cleared at the end");
  endtask

  // Wait until every posted descriptor that can complete has completed
  task automatic drain(int unsigned limit = 200000);
    int unsigned start = vif.cycle;
    forever begin
      bit done = 1;
      for (int ring = 0; ring < NumRings; ring++) begin
        int unsigned expected = (model.fail_index[ring] >= 0) ? model.fail_index[ring] :
            model.posted[ring].size();
        if (!software.paused[ring]) software.consume(ring);
        if (model.dispatched[ring] != expected || model.cpl_written[ring] != expected) done = 0;
      end
      if (done && dispatcher.empty() && vif.mem_fe_idle) break;
      if (vif.cycle - start > limit) begin
        fail("drain did not finish");
        for (int ring = 0; ring < NumRings; ring++) begin
          $display("ring %0d posted %0d fetched %0d dispatched %0d written %0d fail %0d", ring,
                   model.posted[ring].size(), model.fetched[ring], model.dispatched[ring],
                   model.cpl_written[ring], model.fail_index[ring]);
        end
        $fatal(1, "stuck");
      end
      idle_cycles(4);
    end
    idle_cycles(40);
  endtask

  // Pointer registers against the model at rest
  task automatic check_rings();
    lite.expect_read(RegStatus, 32'h1, "STATUS idle at rest", 32'h3);
    for (int ring = 0; ring < NumRings; ring++) begin
      int unsigned sq_size = 1 << model.sq_log2[ring];
      int unsigned cq_size = 1 << model.cq_log2[ring];
      int unsigned head = (model.fail_index[ring] >= 0) ? model.fail_index[ring] :
          model.posted[ring].size();
      lite.expect_read(ring_reg(ring, RingSqHead), head % sq_size, $sformatf("SQ_HEAD %0d", ring));
      lite.expect_read(ring_reg(ring, RingCqTail), model.cpl_written[ring] % cq_size, $sformatf(
                       "CQ_TAIL %0d", ring));
      lite.expect_read(ring_reg(ring, RingStatus), (model.fail_index[ring] >= 0) ? 1 : 0, $sformatf(
                       "RING_STATUS %0d", ring));
    end
  endtask

  // Interrupt status against the responses the memory model sent
  task automatic check_interrupts();
    bit [31:0] status;
    bit [16:0] expected = {1'b0, model.fetch_error_seen, model.done_seen};
    bit [16:0] enable = 17'($urandom);
    lite.expect_read(RegIntStatus, 32'(expected), "INT_STATUS");
    lite.write(RegIntEnable, 32'(enable));
    idle_cycles(1);
    if (vif.irq !== |(expected & enable)) fail("irq level");
    lite.write(RegIntEnable, 32'h1ffff);
    idle_cycles(1);
    if (vif.irq !== |expected) fail("irq with every source enabled");
    lite.write(RegIntStatus, 32'(expected) & 32'h0000_00ff);
    lite.expect_read(RegIntStatus, 32'(expected) & 32'h0001_ff00, "INT_STATUS after W1C");
    lite.write(RegIntStatus, 32'hffff_ffff);
    lite.expect_read(RegIntStatus, 0, "INT_STATUS cleared");
    idle_cycles(1);
    if (vif.irq !== 1'b0) fail("irq after clear");
    model.done_seen = '0;
    model.fetch_error_seen = '0;
  endtask

  // Idle latency of decode and of completion issue
  task automatic latency_test();
    int unsigned op_cycle;
    memory.latency_min = 20;
    memory.latency_max = 20;
    memory.fetch_ready_pct = 100;
    memory.cpl_ready_pct = 100;
    dispatcher.op_ready_pct = 100;
    software.configure(0, 4, 4, 48'h1234_0000_1000, 48'h1234_8000_0000);
    lite.write(RegCtrl, 1);
    for (int trial = 0; trial < 4; trial++) begin
      int unsigned ops_before = model.total_ops;
      software.post(0, 1);
      while (model.total_ops == ops_before) @(posedge clk);
      op_cycle = dispatcher.last_op_cycle;
      if (op_cycle - memory.last_beat_cycle[0] > 3) begin
        fail($sformatf("last beat to op took %0d cycles", op_cycle - memory.last_beat_cycle[0]));
      end
      while (dispatcher.retire_count == trial) @(posedge clk);
      @(posedge clk);
      @(posedge clk);
      if (memory.last_cpl_cycle != dispatcher.last_retire_cycle + 1) begin
        fail($sformatf(
             "retire to completion took %0d cycles",
             memory.last_cpl_cycle - dispatcher.last_retire_cycle
             ));
      end
      drain();
    end
    $display("latency: last beat to op %0d cycles", op_cycle - memory.last_beat_cycle[0]);
  endtask

  // Rings 0 and 1 with full completion rings must not starve ring 2
  task automatic blocked_rings_test();
    memory.latency_min = 10;
    memory.latency_max = 60;
    memory.fetch_ready_pct = 80;
    memory.cpl_ready_pct = 80;
    dispatcher.op_ready_pct = 80;
    software.configure(0, 5, 1, 48'h0000_2000_0000, 48'h0000_9000_0000);
    software.configure(1, 5, 1, 48'h0001_3000_0fc0, 48'h0001_9100_0000);
    software.configure(2, 5, 3, 48'h0002_4000_0000, 48'h0002_9200_0000);
    software.paused[0] = 1;
    software.paused[1] = 1;
    software.post(0, 24);
    software.post(1, 24);
    idle_cycles(300);
    software.post(2, 10);
    begin
      int unsigned start = vif.cycle;
      while (model.cpl_written[2] < 10) begin
        software.consume(2);
        if (vif.cycle - start > 20000) begin
          fail("ring 2 starved by rings with full completion rings");
          break;
        end
        idle_cycles(8);
      end
    end
    idle_cycles(200);
    if (model.cpl_written[0] != 2 || model.cpl_written[1] != 2) begin
      fail($sformatf(
           "full completion rings wrote %0d and %0d entries",
           model.cpl_written[0],
           model.cpl_written[1]
           ));
    end
    lite.expect_read(ring_reg(0, RingStatus), 2, "RING_STATUS active while blocked");
    lite.expect_read(RegStatus, 0, "STATUS busy while blocked", 32'h1);
    software.paused[0] = 0;
    software.paused[1] = 0;
    drain();
    check_rings();
  endtask

  // Random traffic on every ring
  task automatic traffic_test(int unsigned target);
    int unsigned start_ops = model.total_cpl;
    for (int ring = 0; ring < NumRings; ring++) begin
      bit [47:0] sq_base = {16'($urandom), 32'h1000_0000 * (ring + 1)} + 48'(64 * $urandom_range(
          127, 0
      ));
      bit [47:0] cq_base = {16'($urandom), 32'h8000_0000 + 32'h0100_0000 * ring} +
          48'(32 * $urandom_range(
          255, 0
      ));
      software.configure(ring, $urandom_range(8, 1), $urandom_range(6, 1), sq_base, cq_base);
    end
    tree_fault_pulses = 0;
    tree_fault_random = 1'b1;
    while (model.total_cpl - start_ops < target) begin
      int ring = $urandom_range(NumRings - 1, 0);
      if ($urandom_range(9, 0) == 0) begin
        memory.latency_min = $urandom_range(40, 2);
        memory.latency_max = memory.latency_min + $urandom_range(80, 0);
        memory.fetch_ready_pct = $urandom_range(100, 30);
        memory.cpl_ready_pct = $urandom_range(100, 30);
        dispatcher.op_ready_pct = $urandom_range(100, 20);
        dispatcher.delay_max = $urandom_range(80, 1);
      end
      software.post(ring, $urandom_range(20, 1));
      for (int other = 0; other < NumRings; other++) begin
        if ($urandom_range(3, 0) != 0) software.consume(other);
      end
      idle_cycles($urandom_range(20, 0));
    end
    drain();
    tree_fault_random = 1'b0;
    @(negedge clk);
    vif.search_fe_tree_fault = 1'b0;
    if (tree_fault_pulses != 0) tree_fault_model = 1'b1;
    expect_tree_fault($sformatf("TREE_FAULT after %0d pulses in traffic", tree_fault_pulses));
    status_write(32'h10);
    expect_tree_fault("TREE_FAULT cleared after traffic");
    $display("tree fault: %0d pulses in traffic", tree_fault_pulses);
    check_rings();
  endtask

  // An error beat stops one ring and leaves the others running
  task automatic fetch_error_test();
    int ring = $urandom_range(NumRings - 1, 0);
    int other = (ring + 1) % NumRings;
    int unsigned other_before;
    software.configure(ring, 6, 4, 48'h0005_5000_0000 + 48'(ring * 64), 48'h0005_9000_0000);
    software.post(ring, 5);
    drain();
    memory.error_ring = ring;
    software.post(ring, 30);
    drain();
    if (model.fail_index[ring] < 0) fail("no fetch carried the error");
    lite.expect_read(ring_reg(ring, RingStatus), 1, "RING_STATUS fetch error");
    lite.expect_read(RegIntStatus, 32'(1) << (8 + ring), "INT_STATUS fetch error",
                     32'(1) << (8 + ring));
    other_before = model.cpl_written[other];
    while (model.posted[other].size() < other_before + 12) begin
      software.post(other, other_before + 12 - model.posted[other].size());
      software.consume(other);
      idle_cycles(10);
    end
    drain();
    if (model.cpl_written[other] != other_before + 12) fail("other ring stopped by fetch error");
    check_rings();
    check_interrupts();
    software.configure(ring, 6, 4, 48'h0005_5000_0000, 48'h0005_9000_0000);
    lite.expect_read(ring_reg(ring, RingStatus), 0, "RING_STATUS after re-enable");
    software.post(ring, 20);
    drain();
    check_rings();
  endtask

  // A restart while a fetch of the ring is outstanding. The late beats are
  // dropped, so the model expects only the descriptors posted after it.
  task automatic restart_test();
    int ring = $urandom_range(NumRings - 1, 0);
    bit [47:0] sq_base = 48'h0006_6000_0000 + 48'(ring * 64);
    bit [47:0] cq_base = 48'h0006_9000_0000;
    int unsigned requests;
    int unsigned start;
    memory.latency_min = 300;
    memory.latency_max = 300;
    memory.fetch_ready_pct = 100;
    software.configure(ring, 4, 3, sq_base, cq_base);
    requests = memory.fetch_requests[ring];
    software.post(ring, 6);
    start = vif.cycle;
    while (memory.fetch_requests[ring] == requests && vif.cycle - start < 1000) idle_cycles(1);
    idle_cycles(20);
    if (memory.beats[ring].size() == 0) fail("no beats owed at the restart");
    lite.expect_read(ring_reg(ring, RingStatus), 2, "RING_STATUS active before the restart");
    lite.write(ring_reg(ring, RingCtrl), 0);
    for (int slot = 0; slot < 8; slot++) memory.mem[cq_base+48'(32*slot)] = '0;
    model.restart(ring);
    software.consumed[ring] = 0;
    lite.write(ring_reg(ring, RingCtrl), 1);
    memory.latency_min = 5;
    memory.latency_max = 40;
    memory.fetch_ready_pct = 80;
    software.post(ring, 5);
    drain();
    if (model.cpl_written[ring] != 5) fail($sformatf("%0d completions after the restart, 5 posted", model.cpl_written[ring]));
    check_rings();
  endtask

  // Commands of a ring handed to the dispatcher up to a cycle, and completion
  // responses of the ring before a cycle
  function automatic int unsigned ops_until(int ring, int unsigned last);
    int unsigned count = 0;
    foreach (dispatcher.op_cycles[ring][i]) if (dispatcher.op_cycles[ring][i] <= last) count++;
    return count;
  endfunction

  function automatic int unsigned done_before(int ring, int unsigned cycle);
    int unsigned count = 0;
    foreach (memory.done_cycles[ring][i]) if (memory.done_cycles[ring][i] < cycle) count++;
    return count;
  endfunction

  // The enable write of a restart in the given cycle, judged by the rule: a
  // command handed on and not completed makes the write be refused, and after
  // a taken write no command of the ring from before it completes. Decode
  // hands a command selected in cycle t to the dispatcher in cycle t + 2 at
  // the earliest, so a command selected in the cycle of the write is seen by
  // then. Returns whether the write was taken.
  task automatic restart_write(int ring, int unsigned cycle, string what, output bit taken);
    int unsigned write_cycle;
    int unsigned done;
    int unsigned handed;
    int unsigned handed_now;
    bit [31:0] status;
    bit [31:0] ctrl;
    lite.write_at(ring_reg(ring, RingCtrl), 1, cycle, write_cycle);
    while (vif.cycle <= write_cycle + 3) @(negedge clk);
    done   = done_before(ring, write_cycle);
    handed = ops_until(ring, write_cycle + 2);
    lite.read(ring_reg(ring, RingStatus), status);
    lite.read(ring_reg(ring, RingCtrl), ctrl);
    taken = !status[2];
    handed_now = ops_until(ring, vif.cycle);
    if (ctrl[0] !== taken) begin
      fail($sformatf("%s: RING_CTRL %0d, ENABLE_REFUSED %0d", what, ctrl[0], status[2]));
    end
    if (taken && handed_now != done) begin
      fail($sformatf("%s: enable taken, %0d handed on, %0d completed", what, handed_now, done));
    end
    if (!taken && handed == done) begin
      fail($sformatf("%s: enable refused with every command handed on completed", what));
    end
    if (taken) begin
      for (int slot = 0; slot < (1 << model.cq_log2[ring]); slot++) begin
        memory.mem[model.cq_base[ring]+48'(32*slot)] = '0;
      end
      model.restart(ring);
      software.consumed[ring] = 0;
      lite.expect_read(ring_reg(ring, RingSqHead), 0, {what, ": SQ_HEAD after the restart"});
      lite.expect_read(ring_reg(ring, RingCqTail), 0, {what, ": CQ_TAIL after the restart"});
    end
  endtask

  // Restarts swept over every cycle around the beats of a fetch, with the
  // ring disabled while the fetch is outstanding
  task automatic restart_window_test();
    int ring = $urandom_range(NumRings - 1, 0);
    bit [47:0] sq_base = 48'h0007_7000_0000;
    bit [47:0] cq_base = 48'h0007_9000_0000;
    int unsigned taken_count = 0;
    int unsigned refused_count = 0;
    memory.latency_min = 30;
    memory.latency_max = 30;
    memory.fetch_ready_pct = 100;
    memory.cpl_ready_pct = 100;
    dispatcher.op_ready_pct = 100;
    dispatcher.delay_max = 6;
    for (int count = 1; count <= 3; count += 2) begin
      for (int offset = -2 * count - 3; offset <= 10; offset++) begin
        string what = $sformatf("restart %0d cycles from the last beat of %0d", offset, count);
        int unsigned requests;
        int unsigned last_beat;
        int unsigned start;
        bit taken;
        software.configure(ring, 4, 4, sq_base, cq_base);
        requests = memory.fetch_requests[ring];
        software.post(ring, count);
        start = vif.cycle;
        while (memory.fetch_requests[ring] == requests && vif.cycle - start < 1000) idle_cycles(1);
        if (memory.beats[ring].size() != 2 * count) begin
          fail($sformatf("%s: %0d beats owed", what, memory.beats[ring].size()));
          continue;
        end
        last_beat = memory.beats[ring][$].due;
        lite.write(ring_reg(ring, RingCtrl), 0);
        restart_write(ring, last_beat + offset, what, taken);
        if (taken) begin
          taken_count++;
          software.post(ring, 2);
        end else begin
          refused_count++;
        end
        drain();
        if (model.cpl_written[ring] != (taken ? 2 : count)) begin
          fail($sformatf("%s: %0d completions", what, model.cpl_written[ring]));
        end
        if (taken) begin
          check_rings();
        end else begin
          lite.expect_read(ring_reg(ring, RingStatus), 4, {what, ": RING_STATUS after a refusal"});
          lite.expect_read(ring_reg(ring, RingSqHead), count, {what, ": SQ_HEAD after a refusal"});
          lite.expect_read(ring_reg(ring, RingCqTail), count, {what, ": CQ_TAIL after a refusal"});
        end
      end
    end
    software.configure(ring, 4, 4, sq_base, cq_base);
    lite.expect_read(ring_reg(ring, RingStatus), 0, "RING_STATUS after the restart sweep");
    $display("restart sweep: %0d taken, %0d refused", taken_count, refused_count);
    if (taken_count == 0 || refused_count == 0) fail("restart sweep did not see both outcomes");
  endtask

  // A restart while fetched descriptors wait for completion slots
  task automatic restart_waiting_test();
    int ring = $urandom_range(NumRings - 1, 0);
    bit taken;
    memory.latency_min = 10;
    memory.latency_max = 40;
    software.configure(ring, 5, 2, 48'h0008_8000_0000, 48'h0008_9000_0000);
    software.paused[ring] = 1;
    software.post(ring, 10);
    idle_cycles(600);
    if (model.cpl_written[ring] != 4 || model.fetched[ring] != 10) begin
      fail($sformatf(
           "restart with descriptors waiting: %0d fetched, %0d completed",
           model.fetched[ring],
           model.cpl_written[ring]
           ));
    end
    lite.expect_read(ring_reg(ring, RingStatus), 2, "RING_STATUS with descriptors waiting");
    lite.write(ring_reg(ring, RingCtrl), 0);
    restart_write(ring, vif.cycle, "restart with descriptors waiting", taken);
    if (!taken) fail("restart with descriptors waiting was refused");
    software.paused[ring] = 0;
    software.post(ring, 3);
    drain();
    if (model.cpl_written[ring] != 3) begin
      fail($sformatf("%0d completions after the waiting restart", model.cpl_written[ring]));
    end
    check_rings();
  endtask

  // Completion ready driven by every pattern of period four, then by runs of
  // stalls up to eight cycles long, so that retires meet the output register
  // and the skid entry in every state of the memory unit's ready
  task automatic cpl_pattern_test();
    int ring = $urandom_range(NumRings - 1, 0);
    int unsigned stalls_before = dispatcher.retire_stalls;
    int unsigned runs_before = dispatcher.retire_stall_runs;
    memory.latency_min = 4;
    memory.latency_max = 12;
    memory.fetch_ready_pct = 100;
    dispatcher.op_ready_pct = 100;
    dispatcher.delay_max = 3;
    software.configure(ring, 5, 5, 48'h000a_1000_0000, 48'h000a_9000_0000);
    for (int pattern = 0; pattern < 16; pattern++) begin
      memory.cpl_ready_pattern  = 16'(pattern);
      memory.cpl_pattern_period = 4;
      software.post(ring, 12);
      idle_cycles(120);
      memory.cpl_pattern_period = 0;
      memory.cpl_ready_pct = 100;
      drain();
    end
    for (int stall = 1; stall <= 8; stall++) begin
      memory.cpl_ready_pattern  = 16'hffff << stall;
      memory.cpl_pattern_period = stall + 1 + (stall % 3);
      software.post(ring, 12);
      idle_cycles(150);
      memory.cpl_pattern_period = 0;
      drain();
    end
    memory.cpl_ready_pct = 80;
    check_rings();
    $display("completion patterns: %0d retire stall cycles in %0d runs",
             dispatcher.retire_stalls - stalls_before, dispatcher.retire_stall_runs - runs_before);
    if (dispatcher.retire_stall_runs - runs_before < 16) fail("skid entry seldom full");
  endtask

  // Two completions held by the memory unit and a third retire waiting. A
  // flush and the restart of the stalled ring must be refused, and the restart
  // of an idle ring is taken; the held completions are then written in order.
  function automatic bit retire_held();
    return vif.disp_fe_retire_valid && !vif.fe_disp_retire_ready;
  endfunction

  task automatic cpl_stall_test();
    int ring = $urandom_range(NumRings - 1, 0);
    int other = (ring + 1 + $urandom_range(NumRings - 2, 0)) % NumRings;
    int unsigned flushes = flush_starts;
    int unsigned start;
    bit taken;
    memory.latency_min = 4;
    memory.latency_max = 8;
    memory.fetch_ready_pct = 100;
    dispatcher.op_ready_pct = 100;
    dispatcher.delay_max = 2;
    software.configure(ring, 4, 4, 48'h000b_1000_0000, 48'h000b_9000_0000);
    software.configure(other, 4, 4, 48'h000b_2000_0000, 48'h000b_a000_0000);
    memory.cpl_ready_pct = 0;
    software.post(ring, 3);
    start = vif.cycle;
    while (!retire_held() && vif.cycle - start < 2000) idle_cycles(1);
    if (!retire_held()) begin
      fail("retire never stalled behind a full skid entry");
    end
    if (model.cpl_written[ring] != 0) fail("completion written while the memory unit refused it");

    lite.write(RegCtrl, 32'h3);
    idle_cycles(4);
    if (flush_starts != flushes) fail("flush started with completions held");
    lite.expect_read(RegStatus, 32'h0, "STATUS busy with completions held", 32'h1);

    lite.write(ring_reg(ring, RingCtrl), 0);
    restart_write(ring, vif.cycle, "restart with completions held", taken);
    if (taken) fail("restart of a ring with completions held was taken");
    lite.write(ring_reg(other, RingCtrl), 0);
    restart_write(other, vif.cycle, "restart beside held completions", taken);
    if (!taken) fail("restart of an idle ring beside held completions was refused");
    if (!retire_held()) begin
      fail("held completions moved while the memory unit refused them");
    end

    memory.cpl_ready_pct = 100;
    drain();
    if (model.cpl_written[ring] != 3) begin
      fail($sformatf("%0d completions after the held ones were released", model.cpl_written[ring]));
    end
    lite.expect_read(ring_reg(ring, RingCqTail), 3, "CQ_TAIL after the held completions");
    lite.write(RegStatus, 32'h8);
    software.configure(ring, 4, 4, 48'h000b_1000_0000, 48'h000b_9000_0000);
    software.post(ring, 4);
    memory.cpl_ready_pct = 80;
    drain();
    check_rings();
  endtask

  // A fatal cause halts fetch and decode
  task automatic fatal_test();
    int unsigned fetches;
    int unsigned ops = model.total_ops;
    lite.write(RegIntEnable, 32'h1_0000);
    @(negedge clk);
    vif.mem_fe_fatal = 3'b010;
    @(negedge clk);
    vif.mem_fe_fatal = '0;
    @(posedge clk);
    if (!vif.fe_disp_halt) fail("halt not raised");
    if (!vif.irq) fail("fatal interrupt not raised");
    lite.expect_read(RegFatalCause, 32'h2, "FATAL_CAUSE");
    lite.expect_read(RegStatus, 32'h2, "STATUS.FATAL", 32'h2);
    lite.expect_read(RegIntStatus, 32'h1_0000, "INT_STATUS fatal", 32'h1_0000);
    fetches = memory.fetch_requests[0];
    software.post(0, 3);
    idle_cycles(300);
    if (memory.fetch_requests[0] != fetches || model.total_ops != ops) fail("work after fatal");
    lite.write(RegIntStatus, 32'h1_0000);
    lite.expect_read(RegFatalCause, 32'h2, "FATAL_CAUSE sticky");
  endtask

  initial begin
    model = new();
    lite = new(vif);
    memory = new(vif, model);
    dispatcher = new(vif, model);
    software = new(vif, lite, model, memory);
    if ($value$plusargs("MIN_OPS=%d", min_ops)) $display("minimum ops %0d", min_ops);
    for (int ring = 0; ring < NumRings; ring++) model.fail_index[ring] = -1;

    reset_test();
    register_test();
    tree_fault_test();
    latency_test();
    blocked_rings_test();
    traffic_test(min_ops);
    fetch_error_test();
    restart_test();
    restart_window_test();
    restart_waiting_test();
    cpl_pattern_test();
    cpl_stall_test();
    check_interrupts();
    fatal_test();

    errors += lite.errors + model.errors + memory.errors + software.errors;
    $display("ops %0d (invalid %0d, composed keys %0d), completions %0d, errors %0d",
             model.total_ops, model.total_invalid, model.total_composed, model.total_cpl, errors);
    $display("set operations %0d valid, %0d INVALID for their trees alone", model.total_set_ops,
             model.total_set_invalid);
    if (errors == 0 && model.total_cpl >= min_ops && model.total_set_ops != 0 &&
        model.total_set_invalid != 0) begin
      $display("PASSED tb_fx_frontend with %0d completions", model.total_cpl);
    end else begin
      $error("FAILED tb_fx_frontend");
    end
    $finish;
  end

endmodule
