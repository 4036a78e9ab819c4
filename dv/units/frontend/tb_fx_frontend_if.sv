// Port bundle of the front end for the unit testbench
interface tb_fx_frontend_if
  import fx_pkg::*;
(
  input logic clk
);
  logic rst_n;
  int unsigned cycle;

  logic                     s_axil_awvalid;
  logic                     s_axil_awready;
  logic [LiteAddrWidth-1:0] s_axil_awaddr;
  logic [              2:0] s_axil_awprot;
  logic                     s_axil_wvalid;
  logic                     s_axil_wready;
  logic [LiteDataWidth-1:0] s_axil_wdata;
  logic [              3:0] s_axil_wstrb;
  logic                     s_axil_bvalid;
  logic                     s_axil_bready;
  logic [              1:0] s_axil_bresp;
  logic                     s_axil_arvalid;
  logic                     s_axil_arready;
  logic [LiteAddrWidth-1:0] s_axil_araddr;
  logic [              2:0] s_axil_arprot;
  logic                     s_axil_rvalid;
  logic                     s_axil_rready;
  logic [LiteDataWidth-1:0] s_axil_rdata;
  logic [              1:0] s_axil_rresp;
  logic                     irq;

  logic                   fe_disp_op_valid;
  fx_op_t                 fe_disp_op;
  logic                   disp_fe_op_ready;
  logic                   disp_fe_retire_valid;
  fx_retire_t             disp_fe_retire;
  logic                   fe_disp_retire_ready;
  logic                   fe_disp_halt;
  logic                   disp_fe_idle;
  logic [TreeIdWidth-1:0] fe_disp_csn_tree;
  logic [   CsnWidth-1:0] disp_fe_csn;

  logic                   fe_cache_tree_write_valid;
  logic [TreeIdWidth-1:0] fe_cache_tree_sel;
  fx_tree_write_t         fe_cache_tree_write;
  fx_tree_entry_t         cache_fe_tree_read;
  logic                   fe_cache_flush_start;
  logic                   cache_fe_flush_busy;
  logic                   mem_fe_flush_busy;
  logic                   fe_mem_stack_write_valid;
  logic [NodeIdWidth-1:0] fe_mem_stack_write;

  logic                   fe_mem_fetch_valid;
  fx_fetch_req_t          fe_mem_fetch;
  logic                   mem_fe_fetch_ready;
  logic                   mem_fe_fetch_beat_valid;
  fx_fetch_beat_t         mem_fe_fetch_beat;
  logic                   fe_mem_cpl_valid;
  fx_cpl_write_t          fe_mem_cpl;
  logic                   mem_fe_cpl_ready;
  logic                   mem_fe_cpl_done_valid;
  fx_cpl_done_t           mem_fe_cpl_done;
  fx_cfg_t                fe_cfg;
  fx_alloc_status_t       mem_fe_alloc_status;
  logic                   fe_mem_bump_write_valid;
  logic [NodeIdWidth-1:0] fe_mem_bump_write;
  fx_fatal_t              mem_fe_fatal;
  logic                   mem_fe_idle;
  logic                   search_fe_tree_fault;
endinterface
