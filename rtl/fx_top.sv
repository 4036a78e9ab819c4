// Forssa-IDX top level. The reset is synchronized once here and every unit
// runs from the released copy.
module fx_top
  import fx_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Register port
  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [LiteAddrWidth-1:0] s_axil_awaddr,
  input  logic [2:0]               s_axil_awprot,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  input  logic [LiteDataWidth-1:0] s_axil_wdata,
  input  logic [3:0]               s_axil_wstrb,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  output logic [1:0]               s_axil_bresp,
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  input  logic [LiteAddrWidth-1:0] s_axil_araddr,
  input  logic [2:0]               s_axil_arprot,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,
  output logic [LiteDataWidth-1:0] s_axil_rdata,
  output logic [1:0]               s_axil_rresp,

  // Memory port
  output logic                    m_axi_awvalid,
  input  logic                    m_axi_awready,
  output logic [AxiIdWidth-1:0]   m_axi_awid,
  output logic [AxiAddrWidth-1:0] m_axi_awaddr,
  output logic [AxiLenWidth-1:0]  m_axi_awlen,
  output logic [2:0]              m_axi_awsize,
  output logic [1:0]              m_axi_awburst,
  output logic [3:0]              m_axi_awcache,
  output logic [2:0]              m_axi_awprot,
  output logic                    m_axi_wvalid,
  input  logic                    m_axi_wready,
  output logic [AxiDataWidth-1:0] m_axi_wdata,
  output logic [AxiStrbWidth-1:0] m_axi_wstrb,
  output logic                    m_axi_wlast,
  input  logic                    m_axi_bvalid,
  output logic                    m_axi_bready,
  input  logic [AxiIdWidth-1:0]   m_axi_bid,
  input  logic [1:0]              m_axi_bresp,
  output logic                    m_axi_arvalid,
  input  logic                    m_axi_arready,
  output logic [AxiIdWidth-1:0]   m_axi_arid,
  output logic [AxiAddrWidth-1:0] m_axi_araddr,
  output logic [AxiLenWidth-1:0]  m_axi_arlen,
  output logic [2:0]              m_axi_arsize,
  output logic [1:0]              m_axi_arburst,
  output logic [3:0]              m_axi_arcache,
  output logic [2:0]              m_axi_arprot,
  input  logic                    m_axi_rvalid,
  output logic                    m_axi_rready,
  input  logic [AxiIdWidth-1:0]   m_axi_rid,
  input  logic [AxiDataWidth-1:0] m_axi_rdata,
  input  logic [1:0]              m_axi_rresp,
  input  logic                    m_axi_rlast,

  output logic irq
);

  logic rst_sync_n;

  // Front end and dispatcher
  logic       fe_disp_op_valid;
  fx_op_t     fe_disp_op;
  logic       disp_fe_op_ready;
  logic       disp_fe_retire_valid;
  fx_retire_t disp_fe_retire;
  logic       fe_disp_retire_ready;
  logic       fe_disp_halt;
  logic       disp_fe_idle;
  logic [TreeIdWidth-1:0] fe_disp_csn_tree;
  logic [CsnWidth-1:0]    disp_fe_csn;

  // Dispatcher and search pipeline
  logic       disp_search_start_valid;
  fx_start_t  disp_search_start;
  logic       search_disp_start_ready;
  logic       search_disp_result_valid;
  fx_result_t search_disp_result;
  logic       disp_search_result_ready;

  // Dispatcher and the update and scan engines
  logic          disp_upd_start_valid;
  fx_upd_start_t disp_upd_start;
  logic          upd_disp_start_ready;
  logic          upd_disp_result_valid;
  fx_result_t    upd_disp_result;
  logic          disp_upd_result_ready;
  logic          disp_scan_start_valid;
  fx_start_t     disp_scan_start;
  logic          scan_disp_start_ready;
  logic          scan_disp_result_valid;
  fx_result_t    scan_disp_result;
  logic          disp_scan_result_ready;

  // Scan engine and memory unit
  logic                   scan_mem_out_valid;
  fx_scan_write_t         scan_mem_out;
  logic                   mem_scan_out_ready;
  logic                   mem_scan_out_done_valid;
  logic                   mem_scan_out_done_error;
  logic                   scan_mem_node_valid;
  fx_writeback_t          scan_mem_node;
  logic                   mem_scan_node_ready;
  logic                   mem_scan_node_idle;
  logic                   scan_mem_reserve_valid;
  logic [NodeIdWidth-1:0] scan_mem_reserve_count;
  logic                   mem_scan_reserve_ok;
  logic                   scan_mem_unreserve_valid;
  logic [NodeIdWidth-1:0] scan_mem_unreserve_count;
  logic                   scan_mem_alloc_valid;
  logic                   mem_scan_alloc_ready;
  logic [NodeIdWidth-1:0] mem_scan_alloc_id;
  logic                   mem_upd_pool_quiet;
  logic [PoolFreeWidth-1:0] mem_disp_pool_free;
  logic                   mem_disp_pool_quiet;

  // Search pipeline and node cache
  logic             search_cache_tree_read_valid;
  logic [TreeIdWidth-1:0] search_cache_tree_read_tree;
  fx_tree_read_t    cache_search_tree_read;
  logic             search_cache_path_write_valid;
  fx_path_write_t   search_cache_path_write;
  logic             search_cache_req_valid;
  fx_node_req_t     search_cache_req;
  logic             cache_search_req_ready;
  logic             cache_search_rsp_valid;
  fx_node_rsp_t     cache_search_rsp;
  logic             cache_wake_valid;
  fx_wake_t         cache_wake;

  // Update engine and scan engine on the node cache
  logic             upd_cache_req_valid;
  fx_node_req_t     upd_cache_req;
  logic             cache_upd_req_ready;
  logic             cache_upd_rsp_valid;
  fx_node_rsp_t     cache_upd_rsp;
  logic             upd_cache_tree_read_valid;
  logic [TreeIdWidth-1:0] upd_cache_tree_read_tree;
  fx_tree_read_t    cache_upd_tree_read;
  logic             scan_cache_req_valid;
  fx_node_req_t     scan_cache_req;
  logic             cache_scan_req_ready;
  logic             cache_scan_rsp_valid;
  fx_node_rsp_t     cache_scan_rsp;
  logic             scan_cache_tree_read_valid;
  logic [TreeIdWidth-1:0] scan_cache_tree_read_tree;
  fx_tree_read_t    cache_scan_tree_read;
  logic             scan_cache_tree_update_valid;
  fx_tree_update_t  scan_cache_tree_update;

  // Update engine and node cache
  logic            upd_cache_count_add_valid;
  fx_count_add_t   upd_cache_count_add;
  logic            cache_upd_count_add_ready;
  logic            cache_upd_count_add_done;
  logic            upd_cache_write_valid;
  fx_node_write_t  upd_cache_write;
  logic            cache_upd_write_ready;
  logic            upd_cache_tree_update_valid;
  fx_tree_update_t upd_cache_tree_update;

  // Front end and node cache
  logic                   fe_cache_tree_write_valid;
  logic [TreeIdWidth-1:0] fe_cache_tree_sel;
  fx_tree_write_t         fe_cache_tree_write;
  fx_tree_entry_t         cache_fe_tree_read;
  logic                   fe_cache_flush_start;
  logic                   cache_fe_flush_busy;

  // Node cache and memory unit
  logic          cache_mem_miss_valid;
  fx_miss_t      cache_mem_miss;
  logic          mem_cache_miss_ready;
  logic          mem_cache_fill_valid;
  fx_fill_t      mem_cache_fill;
  logic          cache_mem_fill_ready;
  logic          cache_mem_wb_valid;
  fx_writeback_t cache_mem_wb;
  logic          mem_cache_wb_ready;
  logic          mem_cache_inval_valid;
  logic [NodeIdWidth-1:0] mem_cache_inval_id;
  logic          cache_mem_inval_ready;

  // Front end and memory unit
  logic             fe_mem_fetch_valid;
  fx_fetch_req_t    fe_mem_fetch;
  logic             mem_fe_fetch_ready;
  logic             mem_fe_fetch_beat_valid;
  fx_fetch_beat_t   mem_fe_fetch_beat;
  logic             fe_mem_cpl_valid;
  fx_cpl_write_t    fe_mem_cpl;
  logic             mem_fe_cpl_ready;
  logic             mem_fe_cpl_done_valid;
  fx_cpl_done_t     mem_fe_cpl_done;
  fx_cfg_t          fe_cfg;
  fx_alloc_status_t mem_fe_alloc_status;
  logic             fe_mem_bump_write_valid;
  logic [NodeIdWidth-1:0] fe_mem_bump_write;
  logic             fe_mem_stack_write_valid;
  logic [NodeIdWidth-1:0] fe_mem_stack_write;
  logic             mem_fe_flush_busy;
  fx_fatal_t        mem_fe_fatal;
  logic             mem_fe_idle;

  // Update engine and allocator
  logic                   upd_mem_reserve_valid;
  logic [NodeIdWidth-1:0] upd_mem_reserve_count;
  logic                   mem_upd_reserve_ok;
  logic                   upd_mem_unreserve_valid;
  logic [NodeIdWidth-1:0] upd_mem_unreserve_count;
  logic                   upd_mem_alloc_valid;
  logic                   mem_upd_alloc_ready;
  logic [NodeIdWidth-1:0] mem_upd_alloc_id;
  logic                   upd_mem_free_valid;
  logic [NodeIdWidth-1:0] upd_mem_free_id;
  logic                   mem_upd_free_ready;
  logic                   upd_mem_limbo_reserve_valid;
  logic [6:0]             upd_mem_limbo_reserve_count;
  logic                   mem_upd_limbo_reserve_ok;
  logic                   upd_mem_limbo_unreserve_valid;
  logic [6:0]             upd_mem_limbo_unreserve_count;

  // Traversal passes that keep freed nodes in limbo
  logic [NumContexts-1:0] search_mem_pass_active;
  logic                   search_fe_tree_fault;
  logic                   upd_fe_tree_fault;
  logic                   engine_fe_tree_fault;
  logic                   scan_fe_tree_fault;
  logic [NumContexts-1:0] upd_mem_pass_active;
  logic [NumContexts-1:0] pass_active;
  logic [NumContexts-1:0][TreeIdWidth-1:0] search_mem_pass_tree;
  logic [NumContexts-1:0][TreeIdWidth-1:0] upd_mem_pass_tree;
  logic [NumContexts-1:0][TreeIdWidth-1:0] pass_tree;
  logic [TreeIdWidth-1:0] upd_mem_free_tree;

  // First pass paths of updates
  logic [NumContexts-1:0] search_upd_pass_valid;
  logic upd_search_pass_read_valid;
  logic [CtxIdWidth-1:0] upd_search_pass_read_ctx;
  logic [LevelWidth-1:0] upd_search_pass_read_level;
  fx_pass_level_t search_upd_pass_level;

  // Fatal causes of the memory unit and both engines
  fx_fatal_t mem_fatal;
  fx_fatal_t upd_fe_fatal;
  fx_fatal_t scan_fe_fatal;

  // Reset release
  fx_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  assign pass_active = search_mem_pass_active | upd_mem_pass_active;

  // A context is in one pass at a time, either way on its own tree
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      pass_tree[c] = upd_mem_pass_active[c] ? upd_mem_pass_tree[c] : search_mem_pass_tree[c];
    end
  end
  assign mem_fe_fatal = mem_fatal | upd_fe_fatal | scan_fe_fatal;
  assign engine_fe_tree_fault = search_fe_tree_fault | upd_fe_tree_fault | scan_fe_tree_fault;

  fx_frontend u_frontend (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_awaddr          (s_axil_awaddr),
    .s_axil_awprot          (s_axil_awprot),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_wdata           (s_axil_wdata),
    .s_axil_wstrb           (s_axil_wstrb),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_araddr          (s_axil_araddr),
    .s_axil_arprot          (s_axil_arprot),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .irq                    (irq),
    .fe_disp_op_valid       (fe_disp_op_valid),
    .fe_disp_op             (fe_disp_op),
    .disp_fe_op_ready       (disp_fe_op_ready),
    .disp_fe_retire_valid   (disp_fe_retire_valid),
    .disp_fe_retire         (disp_fe_retire),
    .fe_disp_retire_ready   (fe_disp_retire_ready),
    .fe_disp_halt           (fe_disp_halt),
    .disp_fe_idle           (disp_fe_idle),
    .fe_disp_csn_tree       (fe_disp_csn_tree),
    .disp_fe_csn            (disp_fe_csn),
    .fe_cache_tree_write_valid(fe_cache_tree_write_valid),
    .fe_cache_tree_sel      (fe_cache_tree_sel),
    .fe_cache_tree_write    (fe_cache_tree_write),
    .cache_fe_tree_read     (cache_fe_tree_read),
    .fe_cache_flush_start   (fe_cache_flush_start),
    .cache_fe_flush_busy    (cache_fe_flush_busy),
    .mem_fe_flush_busy      (mem_fe_flush_busy),
    .fe_mem_fetch_valid     (fe_mem_fetch_valid),
    .fe_mem_fetch           (fe_mem_fetch),
    .mem_fe_fetch_ready     (mem_fe_fetch_ready),
    .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
    .mem_fe_fetch_beat      (mem_fe_fetch_beat),
    .fe_mem_cpl_valid       (fe_mem_cpl_valid),
    .fe_mem_cpl             (fe_mem_cpl),
    .mem_fe_cpl_ready       (mem_fe_cpl_ready),
    .mem_fe_cpl_done_valid  (mem_fe_cpl_done_valid),
    .mem_fe_cpl_done        (mem_fe_cpl_done),
    .fe_cfg                 (fe_cfg),
    .mem_fe_alloc_status    (mem_fe_alloc_status),
    .fe_mem_bump_write_valid(fe_mem_bump_write_valid),
    .fe_mem_bump_write      (fe_mem_bump_write),
    .fe_mem_stack_write_valid(fe_mem_stack_write_valid),
    .fe_mem_stack_write     (fe_mem_stack_write),
    .mem_fe_fatal           (mem_fe_fatal),
    .mem_fe_idle            (mem_fe_idle),
    .search_fe_tree_fault   (engine_fe_tree_fault)
  );

  fx_dispatch u_dispatch (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .fe_disp_op_valid        (fe_disp_op_valid),
    .fe_disp_op              (fe_disp_op),
    .disp_fe_op_ready        (disp_fe_op_ready),
    .disp_fe_retire_valid    (disp_fe_retire_valid),
    .disp_fe_retire          (disp_fe_retire),
    .fe_disp_retire_ready    (fe_disp_retire_ready),
    .fe_disp_halt            (fe_disp_halt),
    .disp_fe_idle            (disp_fe_idle),
    .fe_disp_csn_tree        (fe_disp_csn_tree),
    .disp_fe_csn             (disp_fe_csn),
    .disp_search_start_valid (disp_search_start_valid),
    .disp_search_start       (disp_search_start),
    .search_disp_start_ready (search_disp_start_ready),
    .search_disp_result_valid(search_disp_result_valid),
    .search_disp_result      (search_disp_result),
    .disp_search_result_ready(disp_search_result_ready),
    .disp_upd_start_valid    (disp_upd_start_valid),
    .disp_upd_start          (disp_upd_start),
    .upd_disp_start_ready    (upd_disp_start_ready),
    .upd_disp_result_valid   (upd_disp_result_valid),
    .upd_disp_result         (upd_disp_result),
    .disp_upd_result_ready   (disp_upd_result_ready),
    .disp_scan_start_valid   (disp_scan_start_valid),
    .disp_scan_start         (disp_scan_start),
    .scan_disp_start_ready   (scan_disp_start_ready),
    .scan_disp_result_valid  (scan_disp_result_valid),
    .scan_disp_result        (scan_disp_result),
    .disp_scan_result_ready  (disp_scan_result_ready),
    .mem_disp_pool_free      (mem_disp_pool_free),
    .mem_disp_pool_quiet     (mem_disp_pool_quiet)
  );

  fx_search u_search (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .disp_search_start_valid      (disp_search_start_valid),
    .disp_search_start            (disp_search_start),
    .search_disp_start_ready      (search_disp_start_ready),
    .search_disp_result_valid     (search_disp_result_valid),
    .search_disp_result           (search_disp_result),
    .disp_search_result_ready     (disp_search_result_ready),
    .search_cache_tree_read_valid (search_cache_tree_read_valid),
    .search_cache_tree_read_tree  (search_cache_tree_read_tree),
    .cache_search_tree_read       (cache_search_tree_read),
    .search_cache_path_write_valid(search_cache_path_write_valid),
    .search_cache_path_write      (search_cache_path_write),
    .search_cache_req_valid       (search_cache_req_valid),
    .search_cache_req             (search_cache_req),
    .cache_search_req_ready       (cache_search_req_ready),
    .cache_search_rsp_valid       (cache_search_rsp_valid),
    .cache_search_rsp             (cache_search_rsp),
    .cache_wake_valid             (cache_wake_valid),
    .cache_wake                   (cache_wake),
    .search_mem_pass_active       (search_mem_pass_active),
    .search_mem_pass_tree         (search_mem_pass_tree),
    .search_upd_pass_valid        (search_upd_pass_valid),
    .upd_search_pass_read_valid   (upd_search_pass_read_valid),
    .upd_search_pass_read_ctx     (upd_search_pass_read_ctx),
    .upd_search_pass_read_level   (upd_search_pass_read_level),
    .search_upd_pass_level        (search_upd_pass_level),
    .search_fe_tree_fault         (search_fe_tree_fault)
  );

  fx_nodecache u_nodecache (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .search_cache_tree_read_valid (search_cache_tree_read_valid),
    .search_cache_tree_read_tree  (search_cache_tree_read_tree),
    .cache_search_tree_read       (cache_search_tree_read),
    .search_cache_path_write_valid(search_cache_path_write_valid),
    .search_cache_path_write      (search_cache_path_write),
    .search_cache_req_valid       (search_cache_req_valid),
    .search_cache_req             (search_cache_req),
    .cache_search_req_ready       (cache_search_req_ready),
    .cache_search_rsp_valid       (cache_search_rsp_valid),
    .cache_search_rsp             (cache_search_rsp),
    .cache_wake_valid             (cache_wake_valid),
    .cache_wake                   (cache_wake),
    .upd_cache_count_add_valid    (upd_cache_count_add_valid),
    .upd_cache_count_add          (upd_cache_count_add),
    .cache_upd_count_add_ready    (cache_upd_count_add_ready),
    .cache_upd_count_add_done     (cache_upd_count_add_done),
    .upd_cache_write_valid        (upd_cache_write_valid),
    .upd_cache_write              (upd_cache_write),
    .cache_upd_write_ready        (cache_upd_write_ready),
    .upd_cache_tree_update_valid  (upd_cache_tree_update_valid),
    .upd_cache_tree_update        (upd_cache_tree_update),
    .fe_cache_tree_write_valid    (fe_cache_tree_write_valid),
    .fe_cache_tree_sel            (fe_cache_tree_sel),
    .fe_cache_tree_write          (fe_cache_tree_write),
    .cache_fe_tree_read           (cache_fe_tree_read),
    .fe_cache_flush_start         (fe_cache_flush_start),
    .cache_fe_flush_busy          (cache_fe_flush_busy),
    .cache_mem_miss_valid         (cache_mem_miss_valid),
    .cache_mem_miss               (cache_mem_miss),
    .mem_cache_miss_ready         (mem_cache_miss_ready),
    .mem_cache_fill_valid         (mem_cache_fill_valid),
    .mem_cache_fill               (mem_cache_fill),
    .cache_mem_fill_ready         (cache_mem_fill_ready),
    .cache_mem_wb_valid           (cache_mem_wb_valid),
    .cache_mem_wb                 (cache_mem_wb),
    .mem_cache_wb_ready           (mem_cache_wb_ready),
    .mem_cache_inval_valid        (mem_cache_inval_valid),
    .mem_cache_inval_id           (mem_cache_inval_id),
    .cache_mem_inval_ready        (cache_mem_inval_ready),
    .upd_cache_req_valid          (upd_cache_req_valid),
    .upd_cache_req                (upd_cache_req),
    .cache_upd_req_ready          (cache_upd_req_ready),
    .cache_upd_rsp_valid          (cache_upd_rsp_valid),
    .cache_upd_rsp                (cache_upd_rsp),
    .scan_cache_req_valid         (scan_cache_req_valid),
    .scan_cache_req               (scan_cache_req),
    .cache_scan_req_ready         (cache_scan_req_ready),
    .cache_scan_rsp_valid         (cache_scan_rsp_valid),
    .cache_scan_rsp               (cache_scan_rsp),
    .upd_cache_tree_read_valid    (upd_cache_tree_read_valid),
    .upd_cache_tree_read_tree     (upd_cache_tree_read_tree),
    .cache_upd_tree_read          (cache_upd_tree_read),
    .scan_cache_tree_read_valid   (scan_cache_tree_read_valid),
    .scan_cache_tree_read_tree    (scan_cache_tree_read_tree),
    .cache_scan_tree_read         (cache_scan_tree_read),
    .scan_cache_tree_update_valid (scan_cache_tree_update_valid),
    .scan_cache_tree_update       (scan_cache_tree_update)
  );

  fx_update u_update (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .disp_upd_start_valid         (disp_upd_start_valid),
    .disp_upd_start               (disp_upd_start),
    .upd_disp_start_ready         (upd_disp_start_ready),
    .upd_disp_result_valid        (upd_disp_result_valid),
    .upd_disp_result              (upd_disp_result),
    .disp_upd_result_ready        (disp_upd_result_ready),
    .upd_cache_tree_read_valid    (upd_cache_tree_read_valid),
    .upd_cache_tree_read_tree     (upd_cache_tree_read_tree),
    .cache_upd_tree_read          (cache_upd_tree_read),
    .upd_cache_tree_update_valid  (upd_cache_tree_update_valid),
    .upd_cache_tree_update        (upd_cache_tree_update),
    .upd_cache_req_valid          (upd_cache_req_valid),
    .upd_cache_req                (upd_cache_req),
    .cache_upd_req_ready          (cache_upd_req_ready),
    .cache_upd_rsp_valid          (cache_upd_rsp_valid),
    .cache_upd_rsp                (cache_upd_rsp),
    .cache_wake_valid             (cache_wake_valid),
    .cache_wake                   (cache_wake),
    .upd_cache_count_add_valid    (upd_cache_count_add_valid),
    .upd_cache_count_add          (upd_cache_count_add),
    .cache_upd_count_add_ready    (cache_upd_count_add_ready),
    .cache_upd_count_add_done     (cache_upd_count_add_done),
    .upd_cache_write_valid        (upd_cache_write_valid),
    .upd_cache_write              (upd_cache_write),
    .cache_upd_write_ready        (cache_upd_write_ready),
    .upd_mem_reserve_valid        (upd_mem_reserve_valid),
    .upd_mem_reserve_count        (upd_mem_reserve_count),
    .mem_upd_reserve_ok           (mem_upd_reserve_ok),
    .upd_mem_unreserve_valid      (upd_mem_unreserve_valid),
    .upd_mem_unreserve_count      (upd_mem_unreserve_count),
    .upd_mem_alloc_valid          (upd_mem_alloc_valid),
    .mem_upd_alloc_ready          (mem_upd_alloc_ready),
    .mem_upd_alloc_id             (mem_upd_alloc_id),
    .mem_upd_pool_quiet           (mem_upd_pool_quiet),
    .upd_mem_free_valid           (upd_mem_free_valid),
    .upd_mem_free_id              (upd_mem_free_id),
    .mem_upd_free_ready           (mem_upd_free_ready),
    .upd_mem_limbo_reserve_valid  (upd_mem_limbo_reserve_valid),
    .upd_mem_limbo_reserve_count  (upd_mem_limbo_reserve_count),
    .mem_upd_limbo_reserve_ok     (mem_upd_limbo_reserve_ok),
    .upd_mem_limbo_unreserve_valid(upd_mem_limbo_unreserve_valid),
    .upd_mem_limbo_unreserve_count(upd_mem_limbo_unreserve_count),
    .upd_mem_pass_active          (upd_mem_pass_active),
    .upd_mem_pass_tree            (upd_mem_pass_tree),
    .upd_mem_free_tree            (upd_mem_free_tree),
    .search_upd_pass_valid        (search_upd_pass_valid),
    .upd_search_pass_read_valid   (upd_search_pass_read_valid),
    .upd_search_pass_read_ctx     (upd_search_pass_read_ctx),
    .upd_search_pass_read_level   (upd_search_pass_read_level),
    .search_upd_pass_level        (search_upd_pass_level),
    .upd_fe_fatal                 (upd_fe_fatal),
    .upd_fe_tree_fault            (upd_fe_tree_fault)
  );

  fx_scanset u_scanset (
    .clk                         (clk),
    .rst_n                       (rst_sync_n),
    .disp_scan_start_valid       (disp_scan_start_valid),
    .disp_scan_start             (disp_scan_start),
    .scan_disp_start_ready       (scan_disp_start_ready),
    .scan_disp_result_valid      (scan_disp_result_valid),
    .scan_disp_result            (scan_disp_result),
    .disp_scan_result_ready      (disp_scan_result_ready),
    .scan_cache_tree_read_valid  (scan_cache_tree_read_valid),
    .scan_cache_tree_read_tree   (scan_cache_tree_read_tree),
    .cache_scan_tree_read        (cache_scan_tree_read),
    .scan_cache_tree_update_valid(scan_cache_tree_update_valid),
    .scan_cache_tree_update      (scan_cache_tree_update),
    .scan_cache_req_valid        (scan_cache_req_valid),
    .scan_cache_req              (scan_cache_req),
    .cache_scan_req_ready        (cache_scan_req_ready),
    .cache_scan_rsp_valid        (cache_scan_rsp_valid),
    .cache_scan_rsp              (cache_scan_rsp),
    .cache_wake_valid            (cache_wake_valid),
    .cache_wake                  (cache_wake),
    .scan_mem_out_valid          (scan_mem_out_valid),
    .scan_mem_out                (scan_mem_out),
    .mem_scan_out_ready          (mem_scan_out_ready),
    .mem_scan_out_done_valid     (mem_scan_out_done_valid),
    .mem_scan_out_done_error     (mem_scan_out_done_error),
    .scan_mem_node_valid         (scan_mem_node_valid),
    .scan_mem_node               (scan_mem_node),
    .mem_scan_node_ready         (mem_scan_node_ready),
    .mem_scan_node_idle          (mem_scan_node_idle),
    .scan_mem_reserve_valid      (scan_mem_reserve_valid),
    .scan_mem_reserve_count      (scan_mem_reserve_count),
    .mem_scan_reserve_ok         (mem_scan_reserve_ok),
    .scan_mem_unreserve_valid    (scan_mem_unreserve_valid),
    .scan_mem_unreserve_count    (scan_mem_unreserve_count),
    .scan_mem_alloc_valid        (scan_mem_alloc_valid),
    .mem_scan_alloc_ready        (mem_scan_alloc_ready),
    .mem_scan_alloc_id           (mem_scan_alloc_id),
    .scan_fe_fatal               (scan_fe_fatal),
    .scan_fe_tree_fault          (scan_fe_tree_fault)
  );

  fx_memory u_memory (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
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
    .cache_mem_miss_valid   (cache_mem_miss_valid),
    .cache_mem_miss         (cache_mem_miss),
    .mem_cache_miss_ready   (mem_cache_miss_ready),
    .mem_cache_fill_valid   (mem_cache_fill_valid),
    .mem_cache_fill         (mem_cache_fill),
    .cache_mem_fill_ready   (cache_mem_fill_ready),
    .cache_mem_wb_valid     (cache_mem_wb_valid),
    .cache_mem_wb           (cache_mem_wb),
    .mem_cache_wb_ready     (mem_cache_wb_ready),
    .fe_mem_fetch_valid     (fe_mem_fetch_valid),
    .fe_mem_fetch           (fe_mem_fetch),
    .mem_fe_fetch_ready     (mem_fe_fetch_ready),
    .mem_fe_fetch_beat_valid(mem_fe_fetch_beat_valid),
    .mem_fe_fetch_beat      (mem_fe_fetch_beat),
    .fe_mem_cpl_valid       (fe_mem_cpl_valid),
    .fe_mem_cpl             (fe_mem_cpl),
    .mem_fe_cpl_ready       (mem_fe_cpl_ready),
    .mem_fe_cpl_done_valid  (mem_fe_cpl_done_valid),
    .mem_fe_cpl_done        (mem_fe_cpl_done),
    .fe_cfg                 (fe_cfg),
    .mem_fe_alloc_status    (mem_fe_alloc_status),
    .fe_mem_bump_write_valid(fe_mem_bump_write_valid),
    .fe_mem_bump_write      (fe_mem_bump_write),
    .mem_fe_fatal           (mem_fatal),
    .mem_fe_idle            (mem_fe_idle),
    .upd_mem_reserve_valid  (upd_mem_reserve_valid),
    .upd_mem_reserve_count  (upd_mem_reserve_count),
    .mem_upd_reserve_ok     (mem_upd_reserve_ok),
    .upd_mem_unreserve_valid(upd_mem_unreserve_valid),
    .upd_mem_unreserve_count(upd_mem_unreserve_count),
    .upd_mem_alloc_valid    (upd_mem_alloc_valid),
    .mem_upd_alloc_ready    (mem_upd_alloc_ready),
    .mem_upd_alloc_id       (mem_upd_alloc_id),
    .fe_mem_stack_write_valid(fe_mem_stack_write_valid),
    .fe_mem_stack_write     (fe_mem_stack_write),
    .fe_mem_flush_start     (fe_cache_flush_start),
    .mem_fe_flush_busy      (mem_fe_flush_busy),
    .upd_mem_free_valid     (upd_mem_free_valid),
    .upd_mem_free_id        (upd_mem_free_id),
    .mem_upd_free_ready     (mem_upd_free_ready),
    .search_mem_pass_active (pass_active),
    .search_mem_pass_tree   (pass_tree),
    .upd_mem_free_tree      (upd_mem_free_tree),
    .upd_mem_limbo_reserve_valid(upd_mem_limbo_reserve_valid),
    .upd_mem_limbo_reserve_count(upd_mem_limbo_reserve_count),
    .mem_upd_limbo_reserve_ok(mem_upd_limbo_reserve_ok),
    .upd_mem_limbo_unreserve_valid(upd_mem_limbo_unreserve_valid),
    .upd_mem_limbo_unreserve_count(upd_mem_limbo_unreserve_count),
    .mem_cache_inval_valid  (mem_cache_inval_valid),
    .mem_cache_inval_id     (mem_cache_inval_id),
    .cache_mem_inval_ready  (cache_mem_inval_ready),
    .scan_mem_out_valid     (scan_mem_out_valid),
    .scan_mem_out           (scan_mem_out),
    .mem_scan_out_ready     (mem_scan_out_ready),
    .mem_scan_out_done_valid(mem_scan_out_done_valid),
    .mem_scan_out_done_error(mem_scan_out_done_error),
    .scan_mem_node_valid    (scan_mem_node_valid),
    .scan_mem_node          (scan_mem_node),
    .mem_scan_node_ready    (mem_scan_node_ready),
    .mem_scan_node_idle     (mem_scan_node_idle),
    .scan_mem_reserve_valid (scan_mem_reserve_valid),
    .scan_mem_reserve_count (scan_mem_reserve_count),
    .mem_scan_reserve_ok    (mem_scan_reserve_ok),
    .scan_mem_unreserve_valid(scan_mem_unreserve_valid),
    .scan_mem_unreserve_count(scan_mem_unreserve_count),
    .scan_mem_alloc_valid   (scan_mem_alloc_valid),
    .mem_scan_alloc_ready   (mem_scan_alloc_ready),
    .mem_scan_alloc_id      (mem_scan_alloc_id),
    .mem_upd_pool_quiet     (mem_upd_pool_quiet),
    .mem_disp_pool_free     (mem_disp_pool_free),
    .mem_disp_pool_quiet    (mem_disp_pool_quiet)
  );

endmodule
