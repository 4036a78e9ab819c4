// Protocol and invariant checks of the memory unit
module fx_memory_checker
  import fx_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic             [PoolFreeWidth-1:0] mem_disp_pool_free,
    input logic                                mem_disp_pool_quiet,
    input logic                                mem_upd_pool_quiet,
    input logic                                m_axi_awvalid,
    input logic                                m_axi_awready,
    input logic             [  AxiIdWidth-1:0] m_axi_awid,
    input logic             [AxiAddrWidth-1:0] m_axi_awaddr,
    input logic             [ AxiLenWidth-1:0] m_axi_awlen,
    input logic                                m_axi_wvalid,
    input logic                                m_axi_wready,
    input logic             [AxiDataWidth-1:0] m_axi_wdata,
    input logic             [AxiStrbWidth-1:0] m_axi_wstrb,
    input logic                                m_axi_wlast,
    input logic                                m_axi_bvalid,
    input logic                                m_axi_bready,
    input logic             [  AxiIdWidth-1:0] m_axi_bid,
    input logic             [             1:0] m_axi_bresp,
    input logic                                m_axi_arvalid,
    input logic                                m_axi_arready,
    input logic             [  AxiIdWidth-1:0] m_axi_arid,
    input logic             [AxiAddrWidth-1:0] m_axi_araddr,
    input logic             [ AxiLenWidth-1:0] m_axi_arlen,
    input logic                                m_axi_rvalid,
    input logic                                m_axi_rready,
    input logic             [  AxiIdWidth-1:0] m_axi_rid,
    input logic             [AxiDataWidth-1:0] m_axi_rdata,
    input logic             [             1:0] m_axi_rresp,
    input logic                                m_axi_rlast,
    input logic                                cache_mem_miss_valid,
    input fx_miss_t                            cache_mem_miss,
    input logic                                mem_cache_miss_ready,
    input logic                                mem_cache_fill_valid,
    input fx_fill_t                            mem_cache_fill,
    input logic                                cache_mem_fill_ready,
    input logic                                cache_mem_wb_valid,
    input fx_writeback_t                       cache_mem_wb,
    input logic                                mem_cache_wb_ready,
    input logic                                fe_mem_fetch_valid,
    input fx_fetch_req_t                       fe_mem_fetch,
    input logic                                mem_fe_fetch_ready,
    input logic                                fe_mem_cpl_valid,
    input logic                                mem_fe_cpl_ready,
    input fx_alloc_status_t                    mem_fe_alloc_status,
    input logic             [             2:0] wbuf_occupancy,
    input logic                                fe_mem_stack_write_valid,
    input logic                                mem_fe_flush_busy,
    input logic                                upd_mem_free_valid,
    input logic             [ NodeIdWidth-1:0] upd_mem_free_id,
    input logic                                mem_upd_free_ready,
    input logic                                upd_mem_limbo_unreserve_valid,
    input logic             [             6:0] upd_mem_limbo_unreserve_count,
    input logic                                mem_cache_inval_valid,
    input logic             [ NodeIdWidth-1:0] mem_cache_inval_id,
    input logic                                cache_mem_inval_ready,
    input logic             [             6:0] limbo_occupancy,
    input logic             [             6:0] limbo_reserved,
    input logic             [             6:0] limbo_room,
    input logic             [             7:0] stack_on_chip,
    input logic             [             8:0] stack_usage,
    input logic             [             5:0] stack_refill_count,
    input logic             [             2:0] stack_spill_open,
    input logic                                upd_mem_alloc_valid,
    input logic                                mem_upd_alloc_ready,
    input logic             [ NodeIdWidth-1:0] mem_upd_alloc_id,
    input logic                                scan_mem_out_valid,
    input fx_scan_write_t                      scan_mem_out,
    input logic                                mem_scan_out_ready,
    input logic                                mem_scan_out_done_valid,
    input logic                                scan_mem_node_valid,
    input fx_writeback_t                       scan_mem_node,
    input logic                                mem_scan_node_ready,
    input logic                                mem_scan_node_idle,
    input logic                                scan_mem_unreserve_valid,
    input logic             [ NodeIdWidth-1:0] scan_mem_unreserve_count,
    input logic                                scan_mem_alloc_valid,
    input logic                                mem_scan_alloc_ready,
    input logic             [ NodeIdWidth-1:0] mem_scan_alloc_id,
    input logic             [ NodeIdWidth-1:0] scan_reserved_base,
    input logic                                alloc_resync,
    input logic                                upd_mem_reserve_valid,
    input logic             [ NodeIdWidth-1:0] upd_mem_reserve_count,
    input logic                                mem_upd_reserve_ok,
    input logic                                upd_mem_unreserve_valid,
    input logic             [ NodeIdWidth-1:0] upd_mem_unreserve_count,
    input logic                                scan_mem_reserve_valid,
    input logic             [ NodeIdWidth-1:0] scan_mem_reserve_count,
    input logic                                mem_scan_reserve_ok,
    input logic                                upd_mem_limbo_reserve_valid,
    input logic             [             6:0] upd_mem_limbo_reserve_count,
    input logic                                mem_upd_limbo_reserve_ok,
    input logic                                alloc_upd_take,
    input logic                                alloc_scan_take,
    input logic                                limbo_take,
    input logic             [ NodeIdWidth-1:0] alloc_pool_size,
    input logic             [ NodeIdWidth-1:0] alloc_bump,
    input logic             [ NodeIdWidth-1:0] alloc_stack_depth,
    input logic             [ NodeIdWidth-1:0] upd_reserved_base,
    input logic             [ NodeIdWidth-1:0] alloc_upd_grant,
    input logic             [ NodeIdWidth-1:0] alloc_scan_grant,
    input logic             [ NodeIdWidth-1:0] alloc_scan_return,
    input logic             [             2:0] inval_queue_count,
    input logic                                inval_limbo_ready,
    input logic                                wbuf_wb_drop
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned MaxPoolSize = 1 << 26;
  localparam int unsigned WQueueDepth = 16;
  localparam int unsigned LimboEntries = 64;
  localparam int unsigned StackSlots = 128;
  localparam logic [AxiLenWidth-1:0] FreeListLen = AxiLenWidth'(3);
  localparam int unsigned ScanOpenMax = 16;

  logic [NodeIdWidth-1:0] scan_reserved;
  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic fill_take;
  logic [NumMshrs-1:0] node_read_busy_q;
  logic [BankIdxWidth-1:0] fill_bank_q[NumMshrs];
  logic [AxiLenWidth-1:0] w_len_q[WQueueDepth];
  logic [WQueueDepth-1:0] w_scan_q;
  logic [3:0] w_write_ptr_q;
  logic [3:0] w_read_ptr_q;
  logic [4:0] w_count_q;
  logic [AxiLenWidth-1:0] w_beat_q;
  logic [AxiLenWidth-1:0] w_len_head;
  logic w_expect_last;
  logic [7:0] reads_open_q;
  logic [7:0] writes_open_q;
  logic [3:0] spills_open_q;
  logic refill_open_q;
  logic ar_refill;
  logic aw_spill;
  logic b_spill;
  logic r_refill_last;
  logic scan_out_take;
  logic scan_node_take;
  logic upd_alloc_take;
  logic scan_alloc_take;
  logic [4:0] scan_out_open_q;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign fill_take = mem_cache_fill_valid && cache_mem_fill_ready;

  // The first edge is skipped because a run from a random start state sees no
  // reset edge when the reset was already low at time zero.
  logic clocked_q = 1'b0;

  always_ff @(posedge clk) begin
    clocked_q <= 1'b1;
  end

  // Reset values of the manager valids
  assert_reset_quiet :
  assert property (@(posedge clk) clocked_q === 1'b1 && !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready && !m_axi_bready);

  // Channel stability
  assert_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  assert_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  assert_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  assert_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));
  assert_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // Unit handshakes
  assert_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_cache_fill_valid && !cache_mem_fill_ready |=> mem_cache_fill_valid &&
      $stable(
      mem_cache_fill
  ));
  assert_miss_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_mem_miss_valid && !mem_cache_miss_ready |=> cache_mem_miss_valid &&
      $stable(
      cache_mem_miss
  ));
  assert_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_fetch_valid && !mem_fe_fetch_ready |=> fe_mem_fetch_valid &&
      $stable(
      fe_mem_fetch
  ));
  // The buffer copies a write-back from the port before the handshake
  assert_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_mem_wb_valid && !mem_cache_wb_ready |=> cache_mem_wb_valid && $stable(
      cache_mem_wb
  ));
  assert_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_cpl_valid && !mem_fe_cpl_ready |=> fe_mem_cpl_valid);

  // Bursts stay inside a 4 KiB page
  assert_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (32'(m_axi_araddr[11:0]) + (32'(m_axi_arlen) + 1) * BeatBytes) <=
      PageBytes);
  assert_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BeatBytes) <=
      PageBytes);
  assert_fetch_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_fetch_valid |-> (32'(fe_mem_fetch.addr[11:0]) + (32'(fe_mem_fetch.len) + 1) *
      BeatBytes) <= PageBytes);

  // Burst lengths by ID range
  assert_ar_node_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && (m_axi_arid < AxiIdFetchBase) |-> m_axi_arlen == AxiLenWidth'(BeatsPerNode - 1));
  assert_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awid[5:3] == 3'b101 && m_axi_awlen == '0) ||
      (m_axi_awid[5:2] == 4'b1110 && m_axi_awlen == AxiLenWidth'(BeatsPerNode - 1)) ||
      (m_axi_awid == AxiIdFreeList && m_axi_awlen == FreeListLen) ||
      (m_axi_awid == AxiIdScanOut && m_axi_awlen == '0));
  assert_aw_scan_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && (m_axi_awid == AxiIdScanOut) |-> m_axi_awaddr[4:0] == '0);
  assert_ar_refill_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && (m_axi_arid == AxiIdFreeList) |-> m_axi_arlen == FreeListLen);
  assert_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arid < AxiIdCplBase) || (m_axi_arid == AxiIdFreeList));

  // WLAST against the AW lengths in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_write_ptr_q <= '0;
      w_read_ptr_q <= '0;
      w_count_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (aw_take) begin
        w_len_q[w_write_ptr_q] <= m_axi_awlen;
        w_scan_q[w_write_ptr_q] <= (m_axi_awid == AxiIdScanOut);
        w_write_ptr_q <= w_write_ptr_q + 4'd1;
      end
      if (w_take) begin
        if (m_axi_wlast) begin
          w_beat_q <= '0;
          w_read_ptr_q <= w_read_ptr_q + 4'd1;
        end else begin
          w_beat_q <= w_beat_q + AxiLenWidth'(1);
        end
      end
      w_count_q <= w_count_q + 5'(aw_take) - 5'(w_take && m_axi_wlast);
    end
  end

  assign w_len_head = w_len_q[w_read_ptr_q];
  assign w_expect_last = (w_beat_q == w_len_head);

  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_count_q != '0);
  assert_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_take && (w_count_q != '0) |-> m_axi_wlast == w_expect_last);
  assert_full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !w_scan_q[w_read_ptr_q] |-> m_axi_wstrb == '1);
  assert_w_queue :
  assert property (@(posedge clk) disable iff (!rst_n) w_count_q <= 5'(WQueueDepth));

  // Open transactions stay within the counters, 32 node reads, 32 fetches and a refill at most
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q  <= reads_open_q + 8'(ar_take) - 8'(r_take && m_axi_rlast);
      writes_open_q <= writes_open_q + 8'(aw_take) - 8'(m_axi_bvalid && m_axi_bready);
    end
  end

  assert_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_q <= 8'd65);
  // The write path counts open writes in seven bits
  assert_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open_q <= 8'd127);

  // One read per node slot, fills in bank order
  for (genvar slot = 0; slot < NumMshrs; slot++) begin : g_slot
    logic set_busy;
    logic clear_busy;
    logic fill_here;
    assign set_busy   = ar_take && (m_axi_arid == AxiIdWidth'(slot));
    assign clear_busy = r_take && m_axi_rlast && (m_axi_rid == AxiIdWidth'(slot));
    assign fill_here  = fill_take && (mem_cache_fill.mshr == MshrIdxWidth'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_read_busy_q[slot] <= 1'b0;
      end else if (set_busy || clear_busy) begin
        node_read_busy_q[slot] <= set_busy;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_bank_q[slot] <= '0;
      end else if (fill_here) begin
        fill_bank_q[slot] <= fill_bank_q[slot] + BankIdxWidth'(1);
      end
    end

    assert_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) set_busy |-> !node_read_busy_q[slot]);
    assert_read_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        r_take && (m_axi_rid == AxiIdWidth'(slot)) |-> node_read_busy_q[slot]);
    assert_bank_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_here |-> (mem_cache_fill.bank == fill_bank_q[slot]) &&
        (mem_cache_fill.last == (mem_cache_fill.bank == BankIdxWidth'(NumBanks - 1))));
  end

  // A refill reads lines only after every spill has its response, and a spill waits for the refill
  assign ar_refill = ar_take && (m_axi_arid == AxiIdFreeList);
  assign aw_spill = aw_take && (m_axi_awid == AxiIdFreeList);
  assign b_spill = m_axi_bvalid && m_axi_bready && (m_axi_bid == AxiIdFreeList);
  assign r_refill_last = r_take && m_axi_rlast && (m_axi_rid == AxiIdFreeList);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spills_open_q <= '0;
      refill_open_q <= 1'b0;
    end else begin
      spills_open_q <= spills_open_q + 4'(aw_spill) - 4'(b_spill);
      if (ar_refill || r_refill_last) refill_open_q <= ar_refill;
    end
  end

  assert_refill_after_spill :
  assert property (@(posedge clk) disable iff (!rst_n) ar_refill |-> spills_open_q == '0);
  assert_spill_after_refill :
  assert property (@(posedge clk) disable iff (!rst_n) aw_spill |-> !refill_open_q);
  assert_one_refill :
  assert property (@(posedge clk) disable iff (!rst_n) ar_refill |-> !refill_open_q);

  // Limbo and free stack bounds
  assert_limbo_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) limbo_occupancy <= 7'(LimboEntries));
  assert_limbo_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(limbo_reserved) + 8'(limbo_occupancy) <= 8'(LimboEntries));
  assert_limbo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(limbo_room) + 8'(limbo_reserved) + 8'(limbo_occupancy) == 8'(LimboEntries));
  assert_limbo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_fe_alloc_status.limbo_count == limbo_occupancy);
  assert_stack_on_chip :
  assert property (@(posedge clk) disable iff (!rst_n) stack_on_chip <= 8'(StackSlots));
  assert_stack_usage :
  assert property (@(posedge clk) disable iff (!rst_n) stack_usage <= 9'(StackSlots));
  assert_stack_write_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_mem_stack_write_valid |-> (stack_refill_count == '0) && (stack_spill_open == '0));
  assert_flush_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      mem_fe_flush_busy
  ) |-> (limbo_occupancy == '0) && (spills_open_q == '0));

  // Limbo handshakes, the free side is an assumption on the update engine
  assert_inval_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_cache_inval_valid && !cache_mem_inval_ready |=> mem_cache_inval_valid &&
      $stable(
      mem_cache_inval_id
  ));
  assert_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_free_valid && !mem_upd_free_ready |=> upd_mem_free_valid && $stable(
      upd_mem_free_id
  ));
  // Limbo keeps 26 bits of an id, the pool holds at most 2^26 nodes
  assert_free_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_free_valid |-> upd_mem_free_id < NodeIdWidth'(1 << 26));
  assert_unreserve_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_limbo_unreserve_valid |-> 8'(upd_mem_limbo_unreserve_count) +
      8'(upd_mem_free_valid && mem_upd_free_ready) <= 8'(limbo_reserved));

  // Scan engine handshakes, the input side is an assumption on the engine
  assign scan_out_take   = scan_mem_out_valid && mem_scan_out_ready;
  assign scan_node_take  = scan_mem_node_valid && mem_scan_node_ready;
  assign upd_alloc_take  = upd_mem_alloc_valid && mem_upd_alloc_ready;
  assign scan_alloc_take = scan_mem_alloc_valid && mem_scan_alloc_ready;

  assert_scan_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_out_valid && !mem_scan_out_ready |=> scan_mem_out_valid &&
      $stable(
      scan_mem_out
  ));
  assert_scan_out_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_out_valid |-> scan_mem_out.addr[4:0] == '0);
  assert_scan_node_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_node_valid && !mem_scan_node_ready |=> scan_mem_node_valid &&
      $stable(
      scan_mem_node
  ));
  assert_scan_node_busy :
  assert property (@(posedge clk) disable iff (!rst_n) scan_node_take |=> !mem_scan_node_idle);

  // Scan beats from handshake to done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_out_open_q <= '0;
    end else begin
      scan_out_open_q <= scan_out_open_q + 5'(scan_out_take) - 5'(mem_scan_out_done_valid);
    end
  end

  assert_scan_done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_scan_out_done_valid |-> scan_out_open_q != '0);
  assert_scan_open :
  assert property (@(posedge clk) disable iff (!rst_n) scan_out_open_q <= 5'(ScanOpenMax));

  // Scan reservations of this cycle, with the grant and unreserve still pending
  assign scan_reserved = scan_reserved_base + alloc_scan_grant - alloc_scan_return;

  // One id per cycle across both engines
  assert_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(upd_alloc_take && scan_alloc_take));
  assert_alloc_id_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_alloc_take |-> mem_scan_alloc_id == mem_upd_alloc_id);
  assert_scan_alloc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) scan_alloc_take |-> scan_reserved != '0);
  assert_scan_unreserve_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_unreserve_valid |-> scan_mem_unreserve_count <= scan_reserved);

  // Reserve answers leave a register exactly one cycle after the request, and the amount
  // counted in that cycle is the one answered
  assert_upd_answer_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_upd_reserve_ok |-> $past(upd_mem_reserve_valid));
  assert_upd_answer_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(upd_mem_reserve_valid) |->
      alloc_upd_grant == (mem_upd_reserve_ok ? $past(upd_mem_reserve_count) : '0));
  assert_scan_answer_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_scan_reserve_ok |-> $past(scan_mem_reserve_valid));
  assert_scan_answer_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(scan_mem_reserve_valid) |->
      alloc_scan_grant == (mem_scan_reserve_ok ? $past(scan_mem_reserve_count) : '0));
  assert_limbo_answer_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_upd_limbo_reserve_ok |-> $past(upd_mem_limbo_reserve_valid));
  assert_limbo_answer_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_limbo_reserve_valid |=> mem_upd_limbo_reserve_ok == $past(limbo_take));

  // Requesters send nothing that depends on an open answer. The scan engine has one
  // request, so it stays silent while its answer is on the way, and the update engine
  // gives back only reservations it has been told of.
  assert_scan_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_reserve_valid |=> !scan_mem_reserve_valid && !scan_mem_unreserve_valid);
  assert_upd_unreserve_told :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_unreserve_valid |-> upd_mem_unreserve_count <= upd_reserved_base);

  // Granted and not yet returned reservations never exceed the free nodes. The pending
  // changes count from the decision, and a grant of nothing is always allowed.
  logic [NodeIdWidth+3:0] free_nodes;
  logic [NodeIdWidth+3:0] reserved_nodes;
  logic [NodeIdWidth+3:0] granted_nodes;

  assign free_nodes = (alloc_bump < alloc_pool_size ?
      (NodeIdWidth + 4)'(alloc_pool_size - alloc_bump) : '0) + (NodeIdWidth + 4)'(alloc_stack_depth);
  assign reserved_nodes = (NodeIdWidth + 4)'(upd_reserved_base) + (NodeIdWidth + 4)'(alloc_upd_grant) +
      (NodeIdWidth + 4)'(scan_reserved);
  assign granted_nodes = (alloc_upd_take ? (NodeIdWidth + 4)'(upd_mem_reserve_count) : '0) +
      (alloc_scan_take ? (NodeIdWidth + 4)'(scan_mem_reserve_count) : '0);

  assert_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_nodes != '0 |-> reserved_nodes + granted_nodes <= free_nodes);
  assert_limbo_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      limbo_take |-> 8'(limbo_reserved) + 8'(limbo_occupancy) + 8'(upd_mem_limbo_reserve_count) <=
      8'(LimboEntries));

  // Every id the set engine writes is invalidated in the cache before its
  // write counts as answered, and no cached copy of it is written back meanwhile
  int unsigned scan_stale[int unsigned];
  int unsigned scan_stale_count;
  logic scan_inval_take;
  logic wb_take;
  logic wb_id_stale;
  logic wb_stale_seen_q;

  assign scan_inval_take = mem_cache_inval_valid && cache_mem_inval_ready && !inval_limbo_ready;
  assign wb_take = cache_mem_wb_valid && mem_cache_wb_ready;

  always_comb begin
    wb_id_stale = scan_stale.exists(cache_mem_wb.id);
  end

  // A write-back that waited on the port while its id was stale is dead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_stale_seen_q <= 1'b0;
    end else if (wb_take) begin
      wb_stale_seen_q <= 1'b0;
    end else if (cache_mem_wb_valid && wb_id_stale) begin
      wb_stale_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_stale.delete();
      scan_stale_count <= 0;
    end else begin
      if (scan_inval_take) begin
        if (scan_stale.exists(mem_cache_inval_id)) begin
          if (scan_stale[mem_cache_inval_id] == 1) scan_stale.delete(mem_cache_inval_id);
          else scan_stale[mem_cache_inval_id]--;
        end
      end
      if (scan_node_take) begin
        if (scan_stale.exists(scan_mem_node.id)) scan_stale[scan_mem_node.id]++;
        else scan_stale[scan_mem_node.id] = 1;
      end
      scan_stale_count <= scan_stale_count + 32'(scan_node_take) - 32'(scan_inval_take);
    end
  end

  assert_scan_inval_known :
  assert property (@(posedge clk) disable iff (!rst_n) scan_inval_take |-> scan_stale.exists(
      mem_cache_inval_id
  ));
  assert_scan_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) scan_stale_count == 32'(inval_queue_count));
  assert_scan_idle_invalidated :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_scan_node_idle |-> scan_stale_count == 0);
  assert_scan_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) scan_node_take |-> inval_queue_count < 3'd4);
  assert_stale_wb_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_take |-> wbuf_wb_drop == (wb_stale_seen_q || wb_id_stale));
  assert_drop_taken :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_wb_drop |-> wb_take);
  assert_drop_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbuf_wb_drop && !scan_node_take |=> wbuf_occupancy <= $past(
      wbuf_occupancy
  ));

  // Buffer and allocator bounds
  assert_wbuf_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_occupancy <= 3'd4);
  assert_wb_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbuf_occupancy == 3'd4 |-> !mem_cache_wb_ready || wbuf_wb_drop);
  assert_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_fe_alloc_status.available <= NodeIdWidth'(MaxPoolSize));
  // The dispatcher's free count is the available count of the cycle before, saturated
  assert_pool_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      NodeIdWidth'(mem_disp_pool_free) ==
      $past((mem_fe_alloc_status.available > NodeIdWidth'((1 << PoolFreeWidth) - 1)) ?
            NodeIdWidth'((1 << PoolFreeWidth) - 1) : mem_fe_alloc_status.available));
  assert_pool_quiet_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_disp_pool_quiet == $past(mem_upd_pool_quiet));
  // The recount leaves out the grants of the last cycle
  assert_recount_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_resync |-> (alloc_upd_grant == '0) && (alloc_scan_grant == '0));

endmodule

bind fx_memory fx_memory_checker u_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .mem_disp_pool_free           (mem_disp_pool_free),
    .mem_disp_pool_quiet          (mem_disp_pool_quiet),
    .mem_upd_pool_quiet           (mem_upd_pool_quiet),
    .m_axi_awvalid                (m_axi_awvalid),
    .m_axi_awready                (m_axi_awready),
    .m_axi_awid                   (m_axi_awid),
    .m_axi_awaddr                 (m_axi_awaddr),
    .m_axi_awlen                  (m_axi_awlen),
    .m_axi_wvalid                 (m_axi_wvalid),
    .m_axi_wready                 (m_axi_wready),
    .m_axi_wdata                  (m_axi_wdata),
    .m_axi_wstrb                  (m_axi_wstrb),
    .m_axi_wlast                  (m_axi_wlast),
    .m_axi_bvalid                 (m_axi_bvalid),
    .m_axi_bready                 (m_axi_bready),
    .m_axi_bid                    (m_axi_bid),
    .m_axi_bresp                  (m_axi_bresp),
    .m_axi_arvalid                (m_axi_arvalid),
    .m_axi_arready                (m_axi_arready),
    .m_axi_arid                   (m_axi_arid),
    .m_axi_araddr                 (m_axi_araddr),
    .m_axi_arlen                  (m_axi_arlen),
    .m_axi_rvalid                 (m_axi_rvalid),
    .m_axi_rready                 (m_axi_rready),
    .m_axi_rid                    (m_axi_rid),
    .m_axi_rdata                  (m_axi_rdata),
    .m_axi_rresp                  (m_axi_rresp),
    .m_axi_rlast                  (m_axi_rlast),
    .cache_mem_miss_valid         (cache_mem_miss_valid),
    .cache_mem_miss               (cache_mem_miss),
    .mem_cache_miss_ready         (mem_cache_miss_ready),
    .mem_cache_fill_valid         (mem_cache_fill_valid),
    .mem_cache_fill               (mem_cache_fill),
    .cache_mem_fill_ready         (cache_mem_fill_ready),
    .cache_mem_wb_valid           (cache_mem_wb_valid),
    .cache_mem_wb                 (cache_mem_wb),
    .mem_cache_wb_ready           (mem_cache_wb_ready),
    .fe_mem_fetch_valid           (fe_mem_fetch_valid),
    .fe_mem_fetch                 (fe_mem_fetch),
    .mem_fe_fetch_ready           (mem_fe_fetch_ready),
    .fe_mem_cpl_valid             (fe_mem_cpl_valid),
    .mem_fe_cpl_ready             (mem_fe_cpl_ready),
    .mem_fe_alloc_status          (mem_fe_alloc_status),
    .wbuf_occupancy               (wbuf_occupancy),
    .fe_mem_stack_write_valid     (fe_mem_stack_write_valid),
    .mem_fe_flush_busy            (mem_fe_flush_busy),
    .upd_mem_free_valid           (upd_mem_free_valid),
    .upd_mem_free_id              (upd_mem_free_id),
    .mem_upd_free_ready           (mem_upd_free_ready),
    .upd_mem_limbo_unreserve_valid(upd_mem_limbo_unreserve_valid),
    .upd_mem_limbo_unreserve_count(upd_mem_limbo_unreserve_count),
    .mem_cache_inval_valid        (mem_cache_inval_valid),
    .mem_cache_inval_id           (mem_cache_inval_id),
    .cache_mem_inval_ready        (cache_mem_inval_ready),
    .limbo_occupancy              (u_limbo.occupancy_q),
    .limbo_reserved               (u_limbo.reserved),
    .limbo_room                   (u_limbo.room),
    .stack_on_chip                (u_stack.on_chip_q),
    .stack_usage                  (u_stack.usage),
    .stack_refill_count           (u_stack.refill_count_q),
    .stack_spill_open             (u_stack.spill_open_q),
    .upd_mem_alloc_valid          (upd_mem_alloc_valid),
    .mem_upd_alloc_ready          (mem_upd_alloc_ready),
    .mem_upd_alloc_id             (mem_upd_alloc_id),
    .scan_mem_out_valid           (scan_mem_out_valid),
    .scan_mem_out                 (scan_mem_out),
    .mem_scan_out_ready           (mem_scan_out_ready),
    .mem_scan_out_done_valid      (mem_scan_out_done_valid),
    .scan_mem_node_valid          (scan_mem_node_valid),
    .scan_mem_node                (scan_mem_node),
    .mem_scan_node_ready          (mem_scan_node_ready),
    .mem_scan_node_idle           (mem_scan_node_idle),
    .scan_mem_unreserve_valid     (scan_mem_unreserve_valid),
    .scan_mem_unreserve_count     (scan_mem_unreserve_count),
    .scan_mem_alloc_valid         (scan_mem_alloc_valid),
    .mem_scan_alloc_ready         (mem_scan_alloc_ready),
    .mem_scan_alloc_id            (mem_scan_alloc_id),
    .scan_reserved_base           (u_alloc.scan_reserved_q),
    .alloc_resync                 (u_alloc.resync_q),
    .upd_mem_reserve_valid        (upd_mem_reserve_valid),
    .upd_mem_reserve_count        (upd_mem_reserve_count),
    .mem_upd_reserve_ok           (mem_upd_reserve_ok),
    .upd_mem_unreserve_valid      (upd_mem_unreserve_valid),
    .upd_mem_unreserve_count      (upd_mem_unreserve_count),
    .scan_mem_reserve_valid       (scan_mem_reserve_valid),
    .scan_mem_reserve_count       (scan_mem_reserve_count),
    .mem_scan_reserve_ok          (mem_scan_reserve_ok),
    .upd_mem_limbo_reserve_valid  (upd_mem_limbo_reserve_valid),
    .upd_mem_limbo_reserve_count  (upd_mem_limbo_reserve_count),
    .mem_upd_limbo_reserve_ok     (mem_upd_limbo_reserve_ok),
    .alloc_upd_take               (u_alloc.upd_reserve_take),
    .alloc_scan_take              (u_alloc.scan_reserve_take),
    .limbo_take                   (u_limbo.reserve_take),
    .alloc_pool_size              (u_alloc.pool_size_q),
    .alloc_bump                   (u_alloc.bump_q),
    .alloc_stack_depth            (u_alloc.stack_depth),
    .upd_reserved_base            (u_alloc.upd_reserved_q),
    .alloc_upd_grant              (u_alloc.upd_grant_q),
    .alloc_scan_grant             (u_alloc.scan_grant_q),
    .alloc_scan_return            (u_alloc.scan_return_q),
    .inval_queue_count            (u_inval.count_q),
    .inval_limbo_ready            (inval_limbo_ready),
    .wbuf_wb_drop                 (u_wbuf.wb_drop_q)
);
