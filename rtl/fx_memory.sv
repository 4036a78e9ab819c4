// Memory unit, the only manager on the AXI4 port. Node misses, descriptor
// fetches and stack refills are read through fx_memory_read, completion
// entries, scan output beats, node writes and stack spills go out through
// fx_memory_write, and every node write, from the cache or a set operation,
// passes the four-node buffer in fx_memory_wbuf, which also serves misses on
// nodes still in it. Freed ids wait in fx_memory_limbo, move to the free stack
// in fx_memory_stack, and fx_memory_alloc hands them to both engines. Limbo and
// the set engine's node writes both invalidate cache lines through
// fx_memory_inval.
module fx_memory
  import fx_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // AXI4 manager
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic             [  AxiIdWidth-1:0] m_axi_awid,
    output logic             [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic             [ AxiLenWidth-1:0] m_axi_awlen,
    output logic             [             2:0] m_axi_awsize,
    output logic             [             1:0] m_axi_awburst,
    output logic             [             3:0] m_axi_awcache,
    output logic             [             2:0] m_axi_awprot,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    output logic             [AxiDataWidth-1:0] m_axi_wdata,
    output logic             [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    input  logic             [  AxiIdWidth-1:0] m_axi_bid,
    input  logic             [             1:0] m_axi_bresp,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    output logic             [  AxiIdWidth-1:0] m_axi_arid,
    output logic             [AxiAddrWidth-1:0] m_axi_araddr,
    output logic             [ AxiLenWidth-1:0] m_axi_arlen,
    output logic             [             2:0] m_axi_arsize,
    output logic             [             1:0] m_axi_arburst,
    output logic             [             3:0] m_axi_arcache,
    output logic             [             2:0] m_axi_arprot,
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready,
    input  logic             [  AxiIdWidth-1:0] m_axi_rid,
    input  logic             [AxiDataWidth-1:0] m_axi_rdata,
    input  logic             [             1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
    // Node cache
    input  logic                                cache_mem_miss_valid,
    input  fx_miss_t                            cache_mem_miss,
    output logic                                mem_cache_miss_ready,
    output logic                                mem_cache_fill_valid,
    output fx_fill_t                            mem_cache_fill,
    input  logic                                cache_mem_fill_ready,
    input  logic                                cache_mem_wb_valid,
    input  fx_writeback_t                       cache_mem_wb,
    output logic                                mem_cache_wb_ready,
    // Front end
    input  logic                                fe_mem_fetch_valid,
    input  fx_fetch_req_t                       fe_mem_fetch,
    output logic                                mem_fe_fetch_ready,
    output logic                                mem_fe_fetch_beat_valid,
    output fx_fetch_beat_t                      mem_fe_fetch_beat,
    input  logic                                fe_mem_cpl_valid,
    input  fx_cpl_write_t                       fe_mem_cpl,
    output logic                                mem_fe_cpl_ready,
    output logic                                mem_fe_cpl_done_valid,
    output fx_cpl_done_t                        mem_fe_cpl_done,
    input  fx_cfg_t                             fe_cfg,
    output fx_alloc_status_t                    mem_fe_alloc_status,
    input  logic                                fe_mem_bump_write_valid,
    input  logic             [ NodeIdWidth-1:0] fe_mem_bump_write,
    input  logic                                fe_mem_stack_write_valid,
    input  logic             [ NodeIdWidth-1:0] fe_mem_stack_write,
    input  logic                                fe_mem_flush_start,
    output logic                                mem_fe_flush_busy,
    output fx_fatal_t                           mem_fe_fatal,
    output logic                                mem_fe_idle,
    // Cache line invalidation
    output logic                                mem_cache_inval_valid,
    output logic             [ NodeIdWidth-1:0] mem_cache_inval_id,
    input  logic                                cache_mem_inval_ready,
    // Search passes
    input  logic             [ NumContexts-1:0] search_mem_pass_active,
    input  logic             [ NumContexts-1:0][TreeIdWidth-1:0] search_mem_pass_tree,
    // Update engine
    input  logic                                upd_mem_reserve_valid,
    input  logic             [ NodeIdWidth-1:0] upd_mem_reserve_count,
    output logic                                mem_upd_reserve_ok,
    input  logic                                upd_mem_unreserve_valid,
    input  logic             [ NodeIdWidth-1:0] upd_mem_unreserve_count,
    input  logic                                upd_mem_alloc_valid,
    output logic                                mem_upd_alloc_ready,
    output logic             [ NodeIdWidth-1:0] mem_upd_alloc_id,
    input  logic                                upd_mem_free_valid,
    input  logic             [ NodeIdWidth-1:0] upd_mem_free_id,
    input  logic             [ TreeIdWidth-1:0] upd_mem_free_tree,
    output logic                                mem_upd_free_ready,
    input  logic                                upd_mem_limbo_reserve_valid,
    input  logic             [             6:0] upd_mem_limbo_reserve_count,
    output logic                                mem_upd_limbo_reserve_ok,
    input  logic                                upd_mem_limbo_unreserve_valid,
    input  logic             [             6:0] upd_mem_limbo_unreserve_count,
    output logic                                mem_upd_pool_quiet,
    // Dispatcher
    output logic             [PoolFreeWidth-1:0] mem_disp_pool_free,
    output logic                                mem_disp_pool_quiet,
    // Scan and set engine
    input  logic                                scan_mem_out_valid,
    input  fx_scan_write_t                      scan_mem_out,
    output logic                                mem_scan_out_ready,
    output logic                                mem_scan_out_done_valid,
    output logic                                mem_scan_out_done_error,
    input  logic                                scan_mem_node_valid,
    input  fx_writeback_t                       scan_mem_node,
    output logic                                mem_scan_node_ready,
    output logic                                mem_scan_node_idle,
    input  logic                                scan_mem_reserve_valid,
    input  logic             [ NodeIdWidth-1:0] scan_mem_reserve_count,
    output logic                                mem_scan_reserve_ok,
    input  logic                                scan_mem_unreserve_valid,
    input  logic             [ NodeIdWidth-1:0] scan_mem_unreserve_count,
    input  logic                                scan_mem_alloc_valid,
    output logic                                mem_scan_alloc_ready,
    output logic             [ NodeIdWidth-1:0] mem_scan_alloc_id
);

  localparam int unsigned WbufEntries = 4;
  localparam int unsigned EntryWidth = $clog2(WbufEntries);
  localparam int unsigned RamAddrWidth = EntryWidth + BankIdxWidth;
  localparam int unsigned OccupancyWidth = $clog2(WbufEntries + 1);
  localparam int unsigned GroupWidth = 2;

  // Miss match and forwarding
  logic wbuf_read_match_valid;
  logic [EntryWidth-1:0] wbuf_read_match_entry;
  logic read_wbuf_forward_valid;
  logic [EntryWidth-1:0] read_wbuf_forward_entry;
  logic [MshrIdxWidth-1:0] read_wbuf_forward_mshr;
  logic wbuf_read_forward_ready;
  logic wbuf_read_word_valid;
  fx_fill_t wbuf_read_word;
  logic read_wbuf_word_ready;

  // Node writes
  logic wbuf_write_issue_valid;
  logic [EntryWidth-1:0] wbuf_write_issue_entry;
  logic [AxiAddrWidth-1:0] wbuf_write_issue_addr;
  logic write_wbuf_issue_ready;
  logic write_wbuf_row_valid;
  logic [RamAddrWidth-1:0] write_wbuf_row;
  logic [BankBits-1:0] wbuf_write_row_data;
  logic write_wbuf_done_valid;
  logic [EntryWidth-1:0] write_wbuf_done_entry;

  // Invalidations
  logic wbuf_inval_push_valid;
  logic [NodeIdWidth-1:0] wbuf_inval_push_id;
  logic inval_wbuf_room;
  logic inval_wbuf_wb_match;
  logic inval_scan_pending;
  logic wbuf_scan_idle;
  logic limbo_inval_valid;
  logic [NodeIdWidth-1:0] limbo_inval_id;
  logic inval_limbo_ready;

  // Limbo and free stack
  logic [NodeIdWidth-1:0] limbo_wbuf_id;
  logic wbuf_limbo_pending;
  logic limbo_stack_push_valid;
  logic [NodeIdWidth-1:0] limbo_stack_push_id;
  logic stack_limbo_push_ready;
  logic stack_alloc_pop_ready;
  logic [NodeIdWidth-1:0] stack_alloc_pop_id;
  logic alloc_stack_pop;
  logic stack_push;
  logic [NodeIdWidth-1:0] stack_depth;
  logic [6:0] limbo_count;
  logic limbo_empty;
  logic alloc_reserve_none;
  logic stack_read_refill_valid;
  logic [AxiAddrWidth-1:0] stack_read_refill_addr;
  logic read_stack_refill_ready;
  logic read_stack_beat_valid;
  logic [AxiDataWidth-1:0] read_stack_beat_data;
  logic stack_write_spill_valid;
  logic [AxiAddrWidth-1:0] stack_write_spill_addr;
  logic [GroupWidth-1:0] stack_write_spill_group;
  logic write_stack_spill_ready;
  logic write_stack_row_valid;
  logic [GroupWidth:0] write_stack_row;
  logic [BankBits-1:0] stack_write_row_data;
  logic write_stack_done_valid;

  // Status
  logic [OccupancyWidth-1:0] wbuf_occupancy;
  logic read_idle;
  logic write_idle;
  logic wbuf_idle;
  logic stack_idle;
  logic write_node_error;
  logic write_cpl_error;
  logic write_spill_error;
  logic read_refill_error;

  fx_memory_read #(
      .EntryWidth(EntryWidth)
  ) u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_pool_base          (fe_cfg.pool_base),
      .cache_mem_miss_valid   (cache_mem_miss_valid),
      .cache_mem_miss         (cache_mem_miss),
      .mem_cache_miss_ready   (mem_cache_miss_ready),
      .wbuf_read_match_valid  (wbuf_read_match_valid),
      .wbuf_read_match_entry  (wbuf_read_match_entry),
      .read_wbuf_forward_valid(read_wbuf_forward_valid),
      .read_wbuf_forward_entry(read_wbuf_forward_entry),
      .read_wbuf_forward_mshr (read_wbuf_forward_mshr),
      .wbuf_read_forward_ready(wbuf_read_forward_ready),
      .wbuf_read_word_valid   (wbuf_read_word_valid),
      .wbuf_read_word         (wbuf_read_word),
      .read_wbuf_word_ready   (read_wbuf_word_ready),
      .mem_cache_fill_valid   (mem_cache_fill_valid),
      .mem_cache_fill         (mem_cache_fill),
      .cache_mem_fill_ready   (cache_mem_fill_ready),
      .fe_mem_fetch_valid     (fe_mem_fetch_valid),
      .fe_mem_fetch           (fe_mem_fetch),
      .mem_fe_fetch_ready     (mem_fe_fetch_ready),
      .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
      .mem_fe_fetch_beat      (mem_fe_fetch_beat),
      .stack_read_refill_valid(stack_read_refill_valid),
      .stack_read_refill_addr (stack_read_refill_addr),
      .read_stack_refill_ready(read_stack_refill_ready),
      .read_stack_beat_valid  (read_stack_beat_valid),
      .read_stack_beat_data   (read_stack_beat_data),
      .read_refill_error      (read_refill_error),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .read_idle              (read_idle)
  );

  fx_memory_wbuf #(
      .Entries(WbufEntries)
  ) u_wbuf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_pool_base          (fe_cfg.pool_base),
      .cache_mem_wb_valid     (cache_mem_wb_valid),
      .cache_mem_wb           (cache_mem_wb),
      .mem_cache_wb_ready     (mem_cache_wb_ready),
      .scan_mem_node_valid    (scan_mem_node_valid),
      .scan_mem_node          (scan_mem_node),
      .mem_scan_node_ready    (mem_scan_node_ready),
      .wbuf_scan_idle         (wbuf_scan_idle),
      .wbuf_inval_push_valid  (wbuf_inval_push_valid),
      .wbuf_inval_push_id     (wbuf_inval_push_id),
      .inval_wbuf_room        (inval_wbuf_room),
      .inval_wbuf_wb_match    (inval_wbuf_wb_match),
      .miss_id                (cache_mem_miss.id),
      .wbuf_read_match_valid  (wbuf_read_match_valid),
      .wbuf_read_match_entry  (wbuf_read_match_entry),
      .limbo_wbuf_id          (limbo_wbuf_id),
      .wbuf_limbo_pending     (wbuf_limbo_pending),
      .read_wbuf_forward_valid(read_wbuf_forward_valid),
      .read_wbuf_forward_entry(read_wbuf_forward_entry),
      .read_wbuf_forward_mshr (read_wbuf_forward_mshr),
      .wbuf_read_forward_ready(wbuf_read_forward_ready),
      .wbuf_read_word_valid   (wbuf_read_word_valid),
      .wbuf_read_word         (wbuf_read_word),
      .read_wbuf_word_ready   (read_wbuf_word_ready),
      .wbuf_write_issue_valid (wbuf_write_issue_valid),
      .wbuf_write_issue_entry (wbuf_write_issue_entry),
      .wbuf_write_issue_addr  (wbuf_write_issue_addr),
      .write_wbuf_issue_ready (write_wbuf_issue_ready),
      .write_wbuf_row_valid   (write_wbuf_row_valid),
      .write_wbuf_row         (write_wbuf_row),
      .wbuf_write_row_data    (wbuf_write_row_data),
      .write_wbuf_done_valid  (write_wbuf_done_valid),
      .write_wbuf_done_entry  (write_wbuf_done_entry),
      .wbuf_occupancy         (wbuf_occupancy),
      .wbuf_idle              (wbuf_idle)
  );

  fx_memory_write #(
      .EntryWidth(EntryWidth),
      .GroupWidth(GroupWidth)
  ) u_write (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fe_mem_cpl_valid       (fe_mem_cpl_valid),
      .fe_mem_cpl             (fe_mem_cpl),
      .mem_fe_cpl_ready       (mem_fe_cpl_ready),
      .mem_fe_cpl_done_valid  (mem_fe_cpl_done_valid),
      .mem_fe_cpl_done        (mem_fe_cpl_done),
      .scan_mem_out_valid     (scan_mem_out_valid),
      .scan_mem_out           (scan_mem_out),
      .mem_scan_out_ready     (mem_scan_out_ready),
      .mem_scan_out_done_valid(mem_scan_out_done_valid),
      .mem_scan_out_done_error(mem_scan_out_done_error),
      .wbuf_write_issue_valid (wbuf_write_issue_valid),
      .wbuf_write_issue_entry (wbuf_write_issue_entry),
      .wbuf_write_issue_addr  (wbuf_write_issue_addr),
      .write_wbuf_issue_ready (write_wbuf_issue_ready),
      .write_wbuf_row_valid   (write_wbuf_row_valid),
      .write_wbuf_row         (write_wbuf_row),
      .wbuf_write_row_data    (wbuf_write_row_data),
      .write_wbuf_done_valid  (write_wbuf_done_valid),
      .write_wbuf_done_entry  (write_wbuf_done_entry),
      .stack_write_spill_valid(stack_write_spill_valid),
      .stack_write_spill_addr (stack_write_spill_addr),
      .stack_write_spill_group(stack_write_spill_group),
      .write_stack_spill_ready(write_stack_spill_ready),
      .write_stack_row_valid  (write_stack_row_valid),
      .write_stack_row        (write_stack_row),
      .stack_write_row_data   (stack_write_row_data),
      .write_stack_done_valid (write_stack_done_valid),
      .write_node_error       (write_node_error),
      .write_cpl_error        (write_cpl_error),
      .write_spill_error      (write_spill_error),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .write_idle             (write_idle)
  );

  fx_memory_alloc u_alloc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_pool_size           (fe_cfg.pool_size),
      .fe_mem_bump_write_valid (fe_mem_bump_write_valid),
      .fe_mem_bump_write       (fe_mem_bump_write),
      .fe_mem_stack_write_valid(fe_mem_stack_write_valid),
      .mem_fe_alloc_status     (mem_fe_alloc_status),
      .upd_mem_reserve_valid   (upd_mem_reserve_valid),
      .upd_mem_reserve_count   (upd_mem_reserve_count),
      .mem_upd_reserve_ok      (mem_upd_reserve_ok),
      .upd_mem_unreserve_valid (upd_mem_unreserve_valid),
      .upd_mem_unreserve_count (upd_mem_unreserve_count),
      .upd_mem_alloc_valid     (upd_mem_alloc_valid),
      .mem_upd_alloc_ready     (mem_upd_alloc_ready),
      .mem_upd_alloc_id        (mem_upd_alloc_id),
      .scan_mem_reserve_valid  (scan_mem_reserve_valid),
      .scan_mem_reserve_count  (scan_mem_reserve_count),
      .mem_scan_reserve_ok     (mem_scan_reserve_ok),
      .scan_mem_unreserve_valid(scan_mem_unreserve_valid),
      .scan_mem_unreserve_count(scan_mem_unreserve_count),
      .scan_mem_alloc_valid    (scan_mem_alloc_valid),
      .mem_scan_alloc_ready    (mem_scan_alloc_ready),
      .mem_scan_alloc_id       (mem_scan_alloc_id),
      .alloc_reserve_none      (alloc_reserve_none),
      .mem_disp_pool_free      (mem_disp_pool_free),
      .stack_alloc_pop_ready   (stack_alloc_pop_ready),
      .stack_alloc_pop_id      (stack_alloc_pop_id),
      .alloc_stack_pop         (alloc_stack_pop),
      .stack_push              (stack_push),
      .stack_depth             (stack_depth),
      .limbo_count             (limbo_count)
  );

  fx_memory_limbo u_limbo (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .upd_mem_free_valid           (upd_mem_free_valid),
      .upd_mem_free_id              (upd_mem_free_id),
      .mem_upd_free_ready           (mem_upd_free_ready),
      .search_mem_pass_active       (search_mem_pass_active),
      .search_mem_pass_tree         (search_mem_pass_tree),
      .upd_mem_free_tree            (upd_mem_free_tree),
      .upd_mem_limbo_reserve_valid  (upd_mem_limbo_reserve_valid),
      .upd_mem_limbo_reserve_count  (upd_mem_limbo_reserve_count),
      .mem_upd_limbo_reserve_ok     (mem_upd_limbo_reserve_ok),
      .upd_mem_limbo_unreserve_valid(upd_mem_limbo_unreserve_valid),
      .upd_mem_limbo_unreserve_count(upd_mem_limbo_unreserve_count),
      .limbo_inval_valid            (limbo_inval_valid),
      .limbo_inval_id               (limbo_inval_id),
      .inval_limbo_ready            (inval_limbo_ready),
      .limbo_wbuf_id                (limbo_wbuf_id),
      .wbuf_limbo_pending           (wbuf_limbo_pending),
      .cache_mem_wb_valid           (cache_mem_wb_valid),
      .cache_mem_wb_id              (cache_mem_wb.id),
      .wbuf_limbo_done              (write_wbuf_done_valid),
      .limbo_stack_push_valid       (limbo_stack_push_valid),
      .limbo_stack_push_id          (limbo_stack_push_id),
      .stack_limbo_push_ready       (stack_limbo_push_ready),
      .limbo_count                  (limbo_count),
      .limbo_empty                  (limbo_empty)
  );

  fx_memory_inval u_inval (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wbuf_inval_push_valid(wbuf_inval_push_valid),
      .wbuf_inval_push_id   (wbuf_inval_push_id),
      .inval_wbuf_room      (inval_wbuf_room),
      .cache_mem_wb_id      (cache_mem_wb.id),
      .inval_wbuf_wb_match  (inval_wbuf_wb_match),
      .inval_scan_pending   (inval_scan_pending),
      .limbo_inval_valid    (limbo_inval_valid),
      .limbo_inval_id       (limbo_inval_id),
      .inval_limbo_ready    (inval_limbo_ready),
      .mem_cache_inval_valid(mem_cache_inval_valid),
      .mem_cache_inval_id   (mem_cache_inval_id),
      .cache_mem_inval_ready(cache_mem_inval_ready)
  );

  fx_memory_stack u_stack (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_free_list_base      (fe_cfg.free_list_base),
      .fe_mem_stack_write_valid(fe_mem_stack_write_valid),
      .fe_mem_stack_write      (fe_mem_stack_write),
      .fe_mem_flush_start      (fe_mem_flush_start),
      .mem_fe_flush_busy       (mem_fe_flush_busy),
      .limbo_empty             (limbo_empty),
      .limbo_stack_push_valid  (limbo_stack_push_valid),
      .limbo_stack_push_id     (limbo_stack_push_id),
      .stack_limbo_push_ready  (stack_limbo_push_ready),
      .stack_alloc_pop_ready   (stack_alloc_pop_ready),
      .stack_alloc_pop_id      (stack_alloc_pop_id),
      .alloc_stack_pop         (alloc_stack_pop),
      .stack_push              (stack_push),
      .stack_depth             (stack_depth),
      .stack_read_refill_valid (stack_read_refill_valid),
      .stack_read_refill_addr  (stack_read_refill_addr),
      .read_stack_refill_ready (read_stack_refill_ready),
      .read_stack_beat_valid   (read_stack_beat_valid),
      .read_stack_beat_data    (read_stack_beat_data),
      .stack_write_spill_valid (stack_write_spill_valid),
      .stack_write_spill_addr  (stack_write_spill_addr),
      .stack_write_spill_group (stack_write_spill_group),
      .write_stack_spill_ready (write_stack_spill_ready),
      .write_stack_row_valid   (write_stack_row_valid),
      .write_stack_row         (write_stack_row),
      .stack_write_row_data    (stack_write_row_data),
      .write_stack_done_valid  (write_stack_done_valid),
      .stack_idle              (stack_idle)
  );

  // Fatal causes, one-cycle pulses from registered responses. The cause register has no bit of
  // its own for the free-list region, so a spill error counts as a node write error and a refill
  // error as a read error of a modification, both of which halt the engine.
  assign mem_fe_fatal.modify_read_error = read_refill_error;
  assign mem_fe_fatal.node_write_error = write_node_error || write_spill_error;
  assign mem_fe_fatal.cpl_write_error = write_cpl_error;

  assign mem_upd_pool_quiet = alloc_reserve_none && limbo_empty;

  // The dispatcher's copy leaves a flop, because it crosses to another unit.
  // Nothing is reserved or in limbo in reset, so it resets high.
  logic pool_quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_quiet_q <= 1'b1;
    end else begin
      pool_quiet_q <= mem_upd_pool_quiet;
    end
  end

  assign mem_disp_pool_quiet = pool_quiet_q;

  // A set-engine node counts as answered once its write response is in and
  // its cache line has been invalidated, and only then may its tree be published
  assign mem_scan_node_idle = wbuf_scan_idle && !inval_scan_pending;

  // The buffer counts as busy while it holds any node
  assign mem_fe_idle = read_idle && write_idle && wbuf_idle && (wbuf_occupancy == '0) && stack_idle &&
      !inval_scan_pending;

endmodule
