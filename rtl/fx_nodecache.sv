// Node cache: tags, data banks, miss slots, tree table and path cache. Every
// node access, fill word, count-add, node write, flush read and invalidation
// takes one slot of a four-cycle pipeline (tag compare, bank access, data
// register, output), and all line and miss-slot state changes happen in the
// tag compare stage, so hits, merges into a miss slot and installs are seen in
// slot order.
module fx_nodecache
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                             search_cache_tree_read_valid,
    input  logic           [TreeIdWidth-1:0] search_cache_tree_read_tree,
    output fx_tree_read_t                    cache_search_tree_read,
    input  logic                             search_cache_path_write_valid,
    input  fx_path_write_t                   search_cache_path_write,
    input  logic                             search_cache_req_valid,
    input  fx_node_req_t                     search_cache_req,
    output logic                             cache_search_req_ready,
    output logic                             cache_search_rsp_valid,
    output fx_node_rsp_t                     cache_search_rsp,
    output logic                             cache_wake_valid,
    output fx_wake_t                         cache_wake,

    input  logic                              upd_cache_req_valid,
    input  fx_node_req_t                      upd_cache_req,
    output logic                              cache_upd_req_ready,
    output logic                              cache_upd_rsp_valid,
    output fx_node_rsp_t                      cache_upd_rsp,
    input  logic                              upd_cache_tree_read_valid,
    input  logic            [TreeIdWidth-1:0] upd_cache_tree_read_tree,
    output fx_tree_read_t                     cache_upd_tree_read,
    input  logic                              upd_cache_count_add_valid,
    input  fx_count_add_t                     upd_cache_count_add,
    output logic                              cache_upd_count_add_ready,
    output logic                              cache_upd_count_add_done,
    input  logic                              upd_cache_write_valid,
    input  fx_node_write_t                    upd_cache_write,
    output logic                              cache_upd_write_ready,
    input  logic                              upd_cache_tree_update_valid,
    input  fx_tree_update_t                   upd_cache_tree_update,

    input  logic                              scan_cache_req_valid,
    input  fx_node_req_t                      scan_cache_req,
    output logic                              cache_scan_req_ready,
    output logic                              cache_scan_rsp_valid,
    output fx_node_rsp_t                      cache_scan_rsp,
    input  logic                              scan_cache_tree_read_valid,
    input  logic            [TreeIdWidth-1:0] scan_cache_tree_read_tree,
    output fx_tree_read_t                     cache_scan_tree_read,
    input  logic                              scan_cache_tree_update_valid,
    input  fx_tree_update_t                   scan_cache_tree_update,

    input  logic                             fe_cache_tree_write_valid,
    input  logic           [TreeIdWidth-1:0] fe_cache_tree_sel,
    input  fx_tree_write_t                   fe_cache_tree_write,
    output fx_tree_entry_t                   cache_fe_tree_read,
    input  logic                             fe_cache_flush_start,
    output logic                             cache_fe_flush_busy,

    output logic                            cache_mem_miss_valid,
    output fx_miss_t                        cache_mem_miss,
    input  logic                            mem_cache_miss_ready,
    input  logic                            mem_cache_fill_valid,
    input  fx_fill_t                        mem_cache_fill,
    output logic                            cache_mem_fill_ready,
    output logic                            cache_mem_wb_valid,
    output fx_writeback_t                   cache_mem_wb,
    input  logic                            mem_cache_wb_ready,
    input  logic                            mem_cache_inval_valid,
    input  logic          [NodeIdWidth-1:0] mem_cache_inval_id,
    output logic                            cache_mem_inval_ready
);

  localparam int unsigned TagBits = NodeIdWidth - SetIdxWidth;
  localparam int unsigned PlruBits = CacheWays - 1;
  localparam int unsigned NumLines = CacheSets * CacheWays;
  localparam int unsigned LineIdxWidth = $clog2(NumLines);

  // Slot of stage 0
  logic fill_queue_empty;
  fx_fill_t fill_queue_head;
  fx_count_add_t count_q;
  fx_node_write_t write_q;
  logic [SetIdxWidth-1:0] flush_set;
  logic [CacheWays-1:0] flush_dirty;
  logic [NodeIdWidth-1:0] inval_id;
  logic take_count_write_s0;
  logic take_fill_s0;
  logic take_count_s0;
  logic take_write_s0;
  logic take_flush_s0;
  logic take_inval_s0;
  logic slot_free_s0;
  logic read_accept_s0;
  logic read_behind_s0;
  logic port_urgent;
  logic [NodeIdWidth-1:0] read_id_s0;
  logic [RequesterWidth-1:0] read_requester_s0;
  logic wb_idle;

  logic [NumTrees-1:0] tree_pin;
  logic [NumTrees-1:0][HeightWidth-1:0] tree_height;

  // Stage 1, tag compare
  logic op_take_s0;
  logic [SetIdxWidth-1:0] op_set_s0;
  logic [NodeIdWidth-1:0] held_id_s0;
  logic op_valid_s1;
  logic [NodeIdWidth-1:0] op_id_s1;
  logic [RequesterWidth-1:0] op_requester_s1;
  fx_fill_t fill_s1;
  logic [SetIdxWidth-1:0] set_s1;
  logic [CacheSets-1:0] set_select_s1;
  logic same_set_s1;
  logic [TagBits-1:0] tag_s1;
  logic fill_slot_s1;
  logic count_read_slot_s1;
  logic count_write_slot_s1;
  logic flush_slot_s1;
  logic inval_slot_s1;
  logic [CacheWays-1:0] row_valid;
  logic [CacheWays-1:0] row_filling;
  logic [CacheWays-1:0] row_dirty;
  logic [CacheWays-1:0] row_pinned;
  logic [CacheWays-1:0] row_young;
  logic [CacheWays-1:0] row_held;
  logic [CacheWays-1:0][TagBits-1:0] row_tag;
  logic [CacheWays-1:0][TreeIdWidth-1:0] row_tree;
  logic [CacheWays-1:0][LevelWidth-1:0] row_level;
  logic [PlruBits-1:0] row_plru;

  logic mshr_lookup_hit;
  logic [MshrIdxWidth-1:0] mshr_lookup_idx;
  logic mshr_free_valid;
  logic [MshrIdxWidth-1:0] mshr_free_idx;
  logic [NumMshrs-1:0][NodeIdWidth-1:0] mshr_id;
  logic [NumMshrs-1:0][WayIdxWidth-1:0] mshr_way;
  logic [NumMshrs-1:0][NumRequesters-1:0] mshr_waiters;
  logic [NumMshrs-1:0][TreeIdWidth-1:0] mshr_tree;
  logic [NumMshrs-1:0][LevelWidth-1:0] mshr_level;

  // Stage 1 decisions
  logic row_write;
  logic [CacheWays-1:0] row_valid_next;
  logic [CacheWays-1:0] row_filling_next;
  logic [CacheWays-1:0] row_dirty_next;
  logic [CacheWays-1:0] row_pinned_next;
  logic [CacheWays-1:0] row_young_set;
  logic [CacheWays-1:0] row_young_clear;
  logic [PlruBits-1:0] row_plru_next;
  logic tag_write;
  logic [WayIdxWidth-1:0] way_s1;
  logic attr_write;
  logic [TreeIdWidth-1:0] attr_tree;
  logic [LevelWidth-1:0] attr_level;
  logic mshr_alloc;
  logic [WayIdxWidth-1:0] mshr_alloc_way;
  logic [NumRequesters-1:0] mshr_alloc_waiters;
  logic mshr_merge;
  logic mshr_attr;
  logic [TreeIdWidth-1:0] mshr_attr_tree;
  logic [LevelWidth-1:0] mshr_attr_level;
  logic mshr_release;
  logic mshr_alloc_apply;
  logic [MshrIdxWidth-1:0] mshr_alloc_apply_idx;
  logic bank_read_s1;
  logic victim_read_s1;
  logic [WayIdxWidth-1:0] victim_way_s1;
  logic rsp_valid_s1;
  fx_node_rsp_e rsp_outcome_s1;
  logic count_hit_s1;
  logic count_stop_s1;
  logic count_park_s1;
  logic write_go_s1;
  logic write_stop_s1;
  logic write_park_s1;
  logic fill_last_s1;
  logic wake_valid_s1;
  logic inval_done_s1;
  logic inval_wait_s1;
  logic line_drop_s1;
  logic [WayIdxWidth-1:0] hit_way_s1;
  logic [WayIdxWidth-1:0] fill_way_s1;

  // Stages 2 to 4
  logic op_valid_s2;
  logic [LineIdxWidth-1:0] line_s2;
  logic count_hit_s2;
  logic count_write_s2;
  logic node_write_s2;
  logic wake_valid_s2;
  logic [NumRequesters-1:0] wake_mask_s2;
  logic rsp_valid_s4;
  fx_node_rsp_t rsp_s4;
  fx_node_t rsp_node_upd_s4;
  fx_node_t rsp_node_scan_s4;

  // Miss queue
  logic miss_queue_full;

  fx_nodecache_tree u_tree (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .search_cache_tree_read_valid (search_cache_tree_read_valid),
      .search_cache_tree_read_tree  (search_cache_tree_read_tree),
      .cache_search_tree_read       (cache_search_tree_read),
      .search_cache_path_write_valid(search_cache_path_write_valid),
      .search_cache_path_write      (search_cache_path_write),
      .upd_cache_tree_read_valid    (upd_cache_tree_read_valid),
      .upd_cache_tree_read_tree     (upd_cache_tree_read_tree),
      .cache_upd_tree_read          (cache_upd_tree_read),
      .scan_cache_tree_read_valid   (scan_cache_tree_read_valid),
      .scan_cache_tree_read_tree    (scan_cache_tree_read_tree),
      .cache_scan_tree_read         (cache_scan_tree_read),
      .upd_cache_tree_update_valid  (upd_cache_tree_update_valid),
      .upd_cache_tree_update        (upd_cache_tree_update),
      .scan_cache_tree_update_valid (scan_cache_tree_update_valid),
      .scan_cache_tree_update       (scan_cache_tree_update),
      .fe_cache_tree_write_valid    (fe_cache_tree_write_valid),
      .fe_cache_tree_sel            (fe_cache_tree_sel),
      .fe_cache_tree_write          (fe_cache_tree_write),
      .cache_fe_tree_read           (cache_fe_tree_read),
      .tree_pin                     (tree_pin),
      .tree_height                  (tree_height)
  );

  // Fill words and misses
  fx_nodecache_queues u_queues (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mem_cache_fill_valid(mem_cache_fill_valid),
      .mem_cache_fill      (mem_cache_fill),
      .cache_mem_fill_ready(cache_mem_fill_ready),
      .fill_pop            (take_fill_s0),
      .fill_head           (fill_queue_head),
      .fill_empty          (fill_queue_empty),
      .miss_push           (mshr_alloc_apply),
      .miss_push_mshr      (mshr_alloc_apply_idx),
      .miss_full           (miss_queue_full),
      .mshr_id             (mshr_id),
      .wb_idle             (wb_idle),
      .cache_mem_miss_valid(cache_mem_miss_valid),
      .cache_mem_miss      (cache_mem_miss),
      .mem_cache_miss_ready(mem_cache_miss_ready)
  );

  fx_nodecache_slot u_slot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_cache_flush_start     (fe_cache_flush_start),
      .cache_fe_flush_busy      (cache_fe_flush_busy),
      .mem_cache_inval_valid    (mem_cache_inval_valid),
      .mem_cache_inval_id       (mem_cache_inval_id),
      .cache_mem_inval_ready    (cache_mem_inval_ready),
      .upd_cache_count_add_valid(upd_cache_count_add_valid),
      .upd_cache_count_add      (upd_cache_count_add),
      .cache_upd_count_add_ready(cache_upd_count_add_ready),
      .upd_cache_write_valid    (upd_cache_write_valid),
      .upd_cache_write          (upd_cache_write),
      .cache_upd_write_ready    (cache_upd_write_ready),
      .count_q                  (count_q),
      .write_q                  (write_q),
      .count_stop_s1            (count_stop_s1),
      .count_park_s1            (count_park_s1),
      .count_park_mshr_s1       (mshr_lookup_hit ? mshr_lookup_idx : mshr_free_idx),
      .write_stop_s1            (write_stop_s1),
      .write_park_s1            (write_park_s1),
      .count_write_s2           (count_write_s2),
      .node_write_s2            (node_write_s2),
      .fill_queue_empty         (fill_queue_empty),
      .flush_dirty              (flush_dirty),
      .wb_idle                  (wb_idle),
      .op_valid_s2              (op_valid_s2),
      .count_hit_s2             (count_hit_s2),
      .count_read_slot_s1       (count_read_slot_s1),
      .fill_mshr_s1             (fill_s1.mshr),
      .fill_last_s1             (fill_last_s1),
      .flush_slot_s1            (flush_slot_s1),
      .inval_slot_s1            (inval_slot_s1),
      .inval_done_s1            (inval_done_s1),
      .inval_wait_s1            (inval_wait_s1),
      .mshr_lookup_idx          (mshr_lookup_idx),
      .port_urgent              (port_urgent),
      .read_id_s0               (read_id_s0),
      .read_behind_s0           (read_behind_s0),
      .take_count_write_s0      (take_count_write_s0),
      .take_fill_s0             (take_fill_s0),
      .take_count_s0            (take_count_s0),
      .take_write_s0            (take_write_s0),
      .take_flush_s0            (take_flush_s0),
      .take_inval_s0            (take_inval_s0),
      .slot_free_s0             (slot_free_s0),
      .held_id_s0               (held_id_s0),
      .flush_set                (flush_set),
      .inval_id                 (inval_id)
  );

  fx_nodecache_port u_port (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .upd_cache_req_valid   (upd_cache_req_valid),
      .upd_cache_req         (upd_cache_req),
      .cache_upd_req_ready   (cache_upd_req_ready),
      .cache_upd_rsp_valid   (cache_upd_rsp_valid),
      .cache_upd_rsp         (cache_upd_rsp),
      .scan_cache_req_valid  (scan_cache_req_valid),
      .scan_cache_req        (scan_cache_req),
      .cache_scan_req_ready  (cache_scan_req_ready),
      .cache_scan_rsp_valid  (cache_scan_rsp_valid),
      .cache_scan_rsp        (cache_scan_rsp),
      .search_cache_req_valid(search_cache_req_valid),
      .search_cache_req      (search_cache_req),
      .cache_search_req_ready(cache_search_req_ready),
      .cache_search_rsp_valid(cache_search_rsp_valid),
      .cache_search_rsp      (cache_search_rsp),
      .slot_free_s0          (slot_free_s0),
      .read_accept_s0        (read_accept_s0),
      .read_id_s0            (read_id_s0),
      .read_requester_s0     (read_requester_s0),
      .port_urgent           (port_urgent),
      .rsp_valid_s4          (rsp_valid_s4),
      .rsp_s4                (rsp_s4),
      .rsp_node_upd_s4       (rsp_node_upd_s4),
      .rsp_node_scan_s4      (rsp_node_scan_s4)
  );

  fx_nodecache_decide u_decide (
      .clk                (clk),
      .rst_n              (rst_n),
      .take_count_write_s0(take_count_write_s0),
      .take_fill_s0       (take_fill_s0),
      .take_count_s0      (take_count_s0),
      .take_write_s0      (take_write_s0),
      .take_flush_s0      (take_flush_s0),
      .take_inval_s0      (take_inval_s0),
      .read_accept_s0     (read_accept_s0),
      .read_behind_s0     (read_behind_s0),
      .count_line_s0      (line_s2),
      .fill_head_s0       (fill_queue_head),
      .mshr_id            (mshr_id),
      .mshr_way           (mshr_way),
      .count_id_s0        (count_q.id),
      .write_id_s0        (write_q.id),
      .flush_set_s0       (flush_set),
      .flush_dirty_s0     (flush_dirty),
      .inval_id_s0        (inval_id),
      .read_id_s0         (read_id_s0),
      .read_requester_s0  (read_requester_s0),
      .op_take_s0         (op_take_s0),
      .op_set_s0          (op_set_s0),
      .row_valid          (row_valid),
      .row_filling        (row_filling),
      .row_dirty          (row_dirty),
      .row_pinned         (row_pinned),
      .row_young          (row_young),
      .row_held           (row_held),
      .row_tag            (row_tag),
      .row_tree           (row_tree),
      .row_level          (row_level),
      .row_plru           (row_plru),
      .tree_pin           (tree_pin),
      .tree_height        (tree_height),
      .mshr_lookup_hit    (mshr_lookup_hit),
      .mshr_free_valid    (mshr_free_valid),
      .mshr_waiters       (mshr_waiters),
      .mshr_tree          (mshr_tree),
      .mshr_level         (mshr_level),
      .wb_idle            (wb_idle),
      .miss_queue_full    (miss_queue_full),
      .write_tree         (write_q.node.header.tree),
      .write_level        (write_q.node.header.level),
      .op_valid_s1        (op_valid_s1),
      .op_id_s1           (op_id_s1),
      .op_requester_s1    (op_requester_s1),
      .fill_s1            (fill_s1),
      .set_s1             (set_s1),
      .set_select_s1      (set_select_s1),
      .same_set_s1        (same_set_s1),
      .tag_s1             (tag_s1),
      .fill_slot_s1       (fill_slot_s1),
      .count_read_slot_s1 (count_read_slot_s1),
      .count_write_slot_s1(count_write_slot_s1),
      .flush_slot_s1      (flush_slot_s1),
      .inval_slot_s1      (inval_slot_s1),
      .row_write          (row_write),
      .row_valid_next     (row_valid_next),
      .row_filling_next   (row_filling_next),
      .row_dirty_next     (row_dirty_next),
      .row_pinned_next    (row_pinned_next),
      .row_young_set      (row_young_set),
      .row_young_clear    (row_young_clear),
      .row_plru_next      (row_plru_next),
      .tag_write          (tag_write),
      .way_s1             (way_s1),
      .attr_write         (attr_write),
      .attr_tree          (attr_tree),
      .attr_level         (attr_level),
      .mshr_alloc         (mshr_alloc),
      .mshr_alloc_way     (mshr_alloc_way),
      .mshr_alloc_waiters (mshr_alloc_waiters),
      .mshr_merge         (mshr_merge),
      .mshr_attr          (mshr_attr),
      .mshr_attr_tree     (mshr_attr_tree),
      .mshr_attr_level    (mshr_attr_level),
      .mshr_release       (mshr_release),
      .bank_read_s1       (bank_read_s1),
      .victim_read_s1     (victim_read_s1),
      .victim_way_s1      (victim_way_s1),
      .rsp_valid_s1       (rsp_valid_s1),
      .rsp_outcome_s1     (rsp_outcome_s1),
      .count_hit_s1       (count_hit_s1),
      .count_stop_s1      (count_stop_s1),
      .count_park_s1      (count_park_s1),
      .write_go_s1        (write_go_s1),
      .write_stop_s1      (write_stop_s1),
      .write_park_s1      (write_park_s1),
      .fill_last_s1       (fill_last_s1),
      .wake_valid_s1      (wake_valid_s1),
      .inval_done_s1      (inval_done_s1),
      .inval_wait_s1      (inval_wait_s1),
      .line_drop_s1       (line_drop_s1),
      .hit_way_s1         (hit_way_s1),
      .fill_way_s1        (fill_way_s1)
  );

  fx_nodecache_tags u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_valid     (op_take_s0),
      .lookup_set       (op_set_s0),
      .read_set         (set_s1),
      .read_select      (set_select_s1),
      .read_same_set    (same_set_s1),
      .read_valid       (row_valid),
      .read_filling     (row_filling),
      .read_dirty       (row_dirty),
      .read_pinned      (row_pinned),
      .read_young       (row_young),
      .read_tag         (row_tag),
      .read_tree        (row_tree),
      .read_level       (row_level),
      .read_plru        (row_plru),
      .flush_set        (flush_set),
      .flush_dirty      (flush_dirty),
      .write_valid      (row_write),
      .write_line_valid (row_valid_next),
      .write_filling    (row_filling_next),
      .write_dirty      (row_dirty_next),
      .write_pinned     (row_pinned_next),
      .write_plru       (row_plru_next),
      .write_young_set  (row_young_set),
      .write_young_clear(row_young_clear),
      .tag_write_valid  (tag_write),
      .tag_write_way    (way_s1),
      .tag_write_tag    (tag_s1),
      .attr_write_valid (attr_write),
      .attr_write_way   (way_s1),
      .attr_write_tree  (attr_tree),
      .attr_write_level (attr_level)
  );

  // Lines of fills that woke requesters stay until those requesters return.
  // The install and its line come from the stage 1 flops alone, and whether
  // the fill woke anyone is taken a cycle later, to keep the waiter lookup
  // off the guard's registers.
  fx_nodecache_guard u_guard (
      .clk                 (clk),
      .rst_n               (rst_n),
      .install_s1          (fill_slot_s1 && fill_s1.last && !fill_s1.error),
      .install_line_s1     ({set_s1, fill_way_s1}),
      .install_woken       (wake_valid_s2),
      .install_waiters     (wake_mask_s2),
      .request_s0          (read_accept_s0),
      .request_requester_s0(read_requester_s0),
      .drop_s1             (line_drop_s1),
      .drop_line_s1        ({set_s1, hit_way_s1}),
      .read_select         (set_select_s1),
      .read_held           (row_held)
  );

  fx_nodecache_mshr u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_read_s0   (!(take_count_s0 || take_write_s0 || take_inval_s0)),
      .lookup_read_id_s0(read_id_s0),
      .lookup_held_id_s0(held_id_s0),
      .lookup_id        (op_id_s1),
      .lookup_hit       (mshr_lookup_hit),
      .lookup_idx       (mshr_lookup_idx),
      .free_valid       (mshr_free_valid),
      .free_idx         (mshr_free_idx),
      .slot_id          (mshr_id),
      .slot_way         (mshr_way),
      .slot_waiters     (mshr_waiters),
      .slot_tree        (mshr_tree),
      .slot_level       (mshr_level),
      .alloc_valid      (mshr_alloc),
      .alloc_idx        (mshr_free_idx),
      .alloc_id         (op_id_s1),
      .alloc_way        (mshr_alloc_way),
      .alloc_waiters    (mshr_alloc_waiters),
      .merge_valid      (mshr_merge),
      .merge_idx        (mshr_lookup_idx),
      .merge_requester  (op_requester_s1),
      .attr_valid       (mshr_attr),
      .attr_idx         (fill_s1.mshr),
      .attr_tree        (mshr_attr_tree),
      .attr_level       (mshr_attr_level),
      .release_valid    (mshr_release),
      .release_idx      (fill_s1.mshr),
      .alloc_apply      (mshr_alloc_apply),
      .alloc_apply_idx  (mshr_alloc_apply_idx)
  );

  fx_nodecache_bank u_bank (
      .clk                (clk),
      .rst_n              (rst_n),
      .op_valid_s1        (op_valid_s1),
      .bank_read_s1       (bank_read_s1),
      .victim_read_s1     (victim_read_s1),
      .victim_way_s1      (victim_way_s1),
      .rsp_valid_s1       (rsp_valid_s1),
      .rsp_outcome_s1     (rsp_outcome_s1),
      .op_requester_s1    (op_requester_s1),
      .count_hit_s1       (count_hit_s1),
      .count_write_slot_s1(count_write_slot_s1),
      .write_go_s1        (write_go_s1),
      .fill_slot_s1       (fill_slot_s1),
      .fill_bank_s1       (fill_s1.bank),
      .fill_data_s1       (fill_s1.data),
      .fill_error_s1      (fill_s1.error),
      .set_s1             (set_s1),
      .way_s1             (way_s1),
      .row_tag            (row_tag),
      .wake_valid_s1      (wake_valid_s1),
      .wake_mask_s1       (mshr_waiters[fill_s1.mshr]),
      .count_entry        (count_q.entry),
      .count_delta        (count_q.delta),
      .write_node         (write_q.node),
      .op_valid_s2        (op_valid_s2),
      .line_s2            (line_s2),
      .count_hit_s2       (count_hit_s2),
      .count_write_s2     (count_write_s2),
      .node_write_s2      (node_write_s2),
      .wb_idle            (wb_idle),
      .wake_valid_s2      (wake_valid_s2),
      .wake_mask_s2       (wake_mask_s2),
      .rsp_valid_s4       (rsp_valid_s4),
      .rsp_s4             (rsp_s4),
      .rsp_node_upd_s4    (rsp_node_upd_s4),
      .rsp_node_scan_s4   (rsp_node_scan_s4),
      .cache_wake_valid   (cache_wake_valid),
      .cache_wake         (cache_wake),
      .cache_mem_wb_valid (cache_mem_wb_valid),
      .cache_mem_wb       (cache_mem_wb),
      .mem_cache_wb_ready (mem_cache_wb_ready)
  );

  // A count-add is applied when its write half reaches the banks
  assign cache_upd_count_add_done = count_write_s2;

endmodule
