// Signals of the node cache unit testbench
interface fx_nodecache_tb_if
  import fx_pkg::*;
(
    input logic clk
);
  logic                              rst_n;

  logic                              search_cache_tree_read_valid;
  logic            [TreeIdWidth-1:0] search_cache_tree_read_tree;
  fx_tree_read_t                     cache_search_tree_read;
  logic                              search_cache_path_write_valid;
  fx_path_write_t                    search_cache_path_write;
  logic                              search_cache_req_valid;
  fx_node_req_t                      search_cache_req;
  logic                              cache_search_req_ready;
  logic                              cache_search_rsp_valid;
  fx_node_rsp_t                      cache_search_rsp;
  logic                              cache_wake_valid;
  fx_wake_t                          cache_wake;

  logic                              upd_cache_req_valid;
  fx_node_req_t                      upd_cache_req;
  logic                              cache_upd_req_ready;
  logic                              cache_upd_rsp_valid;
  fx_node_rsp_t                      cache_upd_rsp;
  logic                              upd_cache_tree_read_valid;
  logic            [TreeIdWidth-1:0] upd_cache_tree_read_tree;
  fx_tree_read_t                     cache_upd_tree_read;
  logic                              upd_cache_count_add_valid;
  fx_count_add_t                     upd_cache_count_add;
  logic                              cache_upd_count_add_ready;
  logic                              upd_cache_write_valid;
  fx_node_write_t                    upd_cache_write;
  logic                              cache_upd_write_ready;
  logic                              upd_cache_tree_update_valid;
  fx_tree_update_t                   upd_cache_tree_update;

  logic                              scan_cache_req_valid;
  fx_node_req_t                      scan_cache_req;
  logic                              cache_scan_req_ready;
  logic                              cache_scan_rsp_valid;
  fx_node_rsp_t                      cache_scan_rsp;
  logic                              scan_cache_tree_read_valid;
  logic            [TreeIdWidth-1:0] scan_cache_tree_read_tree;
  fx_tree_read_t                     cache_scan_tree_read;
  logic                              scan_cache_tree_update_valid;
  fx_tree_update_t                   scan_cache_tree_update;

  logic                              fe_cache_tree_write_valid;
  logic            [TreeIdWidth-1:0] fe_cache_tree_sel;
  fx_tree_write_t                    fe_cache_tree_write;
  fx_tree_entry_t                    cache_fe_tree_read;
  logic                              fe_cache_flush_start;
  logic                              cache_fe_flush_busy;

  logic                              cache_mem_miss_valid;
  fx_miss_t                          cache_mem_miss;
  logic                              mem_cache_miss_ready;
  logic                              mem_cache_fill_valid;
  fx_fill_t                          mem_cache_fill;
  logic                              cache_mem_fill_ready;
  logic                              cache_mem_wb_valid;
  fx_writeback_t                     cache_mem_wb;
  logic                              mem_cache_wb_ready;
  logic                              mem_cache_inval_valid;
  logic            [NodeIdWidth-1:0] mem_cache_inval_id;
  logic                              cache_mem_inval_ready;
endinterface
