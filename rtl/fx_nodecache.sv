// Node cache: tags, data banks, miss slots, tree table and path cache. Every
// node access, fill word, count-add, node write and flush read takes one slot
// of a four-cycle pipeline (tag compare, bank access, data register, output),
// and all line and miss-slot state changes happen in the tag compare stage,
// so hits, merges into a miss slot and installs are seen in slot order.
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
    // The access kind is not used here, because latched reads are served like reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  fx_node_req_t                     search_cache_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             cache_search_req_ready,
    output logic                             cache_search_rsp_valid,
    output fx_node_rsp_t                     cache_search_rsp,
    output logic                             cache_wake_valid,
    output fx_wake_t                         cache_wake,

    input  logic            upd_cache_count_add_valid,
    input  fx_count_add_t   upd_cache_count_add,
    output logic            cache_upd_count_add_ready,
    input  logic            upd_cache_write_valid,
    input  fx_node_write_t  upd_cache_write,
    output logic            cache_upd_write_ready,
    input  logic            upd_cache_tree_update_valid,
    input  fx_tree_update_t upd_cache_tree_update,

    input  logic                             fe_cache_tree_write_valid,
    input  logic           [TreeIdWidth-1:0] fe_cache_tree_sel,
    input  fx_tree_write_t                   fe_cache_tree_write,
    output fx_tree_entry_t                   cache_fe_tree_read,
    input  logic                             fe_cache_flush_start,
    output logic                             cache_fe_flush_busy,

    output logic          cache_mem_miss_valid,
    output fx_miss_t      cache_mem_miss,
    input  logic          mem_cache_miss_ready,
    input  logic          mem_cache_fill_valid,
    input  fx_fill_t      mem_cache_fill,
    output logic          cache_mem_fill_ready,
    output logic          cache_mem_wb_valid,
    output fx_writeback_t cache_mem_wb,
    input  logic          mem_cache_wb_ready
);

  localparam int unsigned TagBits = NodeIdWidth - SetIdxWidth;
  localparam int unsigned PlruBits = CacheWays - 1;
  localparam int unsigned NumLines = CacheSets * CacheWays;
  localparam int unsigned LineIdxWidth = $clog2(NumLines);
  localparam int unsigned FillQueueDepth = 2;
  localparam int unsigned PinCountWidth = $clog2(CacheWays + 1);

  typedef enum logic [2:0] {
    KindRead = 3'd0,
    KindFill = 3'd1,
    KindCountRead = 3'd2,
    KindCountWrite = 3'd3,
    KindNodeWrite = 3'd4,
    KindFlush = 3'd5
  } kind_e;

  // Tree-PLRU: bit 0 picks the half, bits 1-2 the quarter, bits 3-6 the way.
  // A set bit points the victim at the upper side.
  function automatic logic [WayIdxWidth-1:0] plru_victim(input logic [PlruBits-1:0] plru,
                                                         input logic [CacheWays-1:0] eligible);
    logic [1:0] half_ok;
    logic [1:0] quarter_ok;
    logic [1:0] pair_ok;
    logic [WayIdxWidth-1:0] way;
    half_ok = {|eligible[7:4], |eligible[3:0]};
    way[2] = half_ok[1] && (plru[0] || !half_ok[0]);
    quarter_ok = {|eligible[{way[2], 2'd2}+:2], |eligible[{way[2], 2'd0}+:2]};
    way[1] = quarter_ok[1] && (plru[{2'd0, way[2]}+3'd1] || !quarter_ok[0]);
    pair_ok = eligible[{way[2], way[1], 1'b0}+:2];
    way[0] = pair_ok[1] && (plru[{1'b0, way[2], way[1]}+3'd3] || !pair_ok[0]);
    plru_victim = way;
  endfunction

  function automatic logic [PlruBits-1:0] plru_touch(input logic [PlruBits-1:0] plru,
                                                     input logic [WayIdxWidth-1:0] way);
    logic [PlruBits-1:0] next;
    next = plru;
    next[0] = !way[2];
    next[{2'd0, way[2]}+3'd1] = !way[1];
    next[{1'b0, way[2], way[1]}+3'd3] = !way[0];
    plru_touch = next;
  endfunction

  function automatic logic pin_rule(input logic pin, input logic [HeightWidth-1:0] height,
                                    input logic [LevelWidth-1:0] level);
    pin_rule = pin && ((HeightWidth + 1)'(level) + (HeightWidth + 1)'(2) >=
                       (HeightWidth + 1)'(height));
  endfunction

  function automatic logic [PinCountWidth-1:0] count_ones(input logic [CacheWays-1:0] bits);
    logic [PinCountWidth-1:0] count;
    count = '0;
    for (int way = 0; way < CacheWays; way++) begin
      count = count + PinCountWidth'(bits[way]);
    end
    count_ones = count;
  endfunction

  function automatic logic [WayIdxWidth-1:0] first_way(input logic [CacheWays-1:0] bits);
    logic [WayIdxWidth-1:0] way;
    way = '0;
    for (int index = CacheWays - 1; index >= 0; index--) begin
      if (bits[index]) begin
        way = WayIdxWidth'(index);
      end
    end
    first_way = way;
  endfunction

  // Header field pickers, the rest of the header is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TreeIdWidth-1:0] header_tree(input fx_node_header_t header);
    header_tree = header.tree;
  endfunction

  function automatic logic [LevelWidth-1:0] header_level(input fx_node_header_t header);
    header_level = header.level;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot of stage 0
  logic fill_queue_empty;
  logic fill_queue_full;
  fx_fill_t fill_queue_head;
  logic count_hold_q;
  logic count_parked_q;
  logic count_busy_q;
  logic [MshrIdxWidth-1:0] count_mshr_q;
  fx_count_add_t count_q;
  logic write_hold_q;
  logic write_parked_q;
  logic write_busy_q;
  logic [MshrIdxWidth-1:0] write_mshr_q;
  fx_node_write_t write_q;
  logic flush_scan_q;
  logic flush_busy_q;
  logic [SetIdxWidth-1:0] flush_set_q;
  logic [CacheWays-1:0] flush_dirty;
  logic count_first_q;
  logic same_node;
  logic count_gate;
  logic write_gate;
  logic count_want;
  logic write_want;
  logic flush_want;
  logic release_block;
  logic bubble_s0;
  logic take_count_write_s0;
  logic take_fill_s0;
  logic take_count_s0;
  logic take_write_s0;
  logic take_flush_s0;
  logic search_accept_s0;
  logic wb_idle;

  logic [NumTrees-1:0] tree_pin;
  logic [NumTrees-1:0][HeightWidth-1:0] tree_height;

  // Stage 1, tag compare
  logic op_valid_s1;
  kind_e op_kind_s1;
  logic [NodeIdWidth-1:0] op_id_s1;
  logic [RequesterWidth-1:0] op_requester_s1;
  logic [WayIdxWidth-1:0] op_way_s1;
  fx_fill_t op_fill_s1;
  logic [SetIdxWidth-1:0] set_s1;
  logic [TagBits-1:0] tag_s1;
  logic [CacheWays-1:0] row_valid;
  logic [CacheWays-1:0] row_filling;
  logic [CacheWays-1:0] row_dirty;
  logic [CacheWays-1:0] row_pinned;
  logic [CacheWays-1:0][TagBits-1:0] row_tag;
  logic [CacheWays-1:0][TreeIdWidth-1:0] row_tree;
  logic [CacheWays-1:0][LevelWidth-1:0] row_level;
  logic [PlruBits-1:0] row_plru;
  logic [CacheWays-1:0] hit_ways;
  logic [CacheWays-1:0] want_pin;
  logic [CacheWays-1:0] eligible;
  logic hit;
  logic [WayIdxWidth-1:0] hit_way;
  logic victim_valid;
  logic [WayIdxWidth-1:0] victim_way;
  logic victim_dirty;
  logic alloc_ok;
  logic pin_room;
  logic [TreeIdWidth-1:0] fill_tree;
  logic [LevelWidth-1:0] fill_level;
  logic [TreeIdWidth-1:0] write_tree;
  logic [LevelWidth-1:0] write_level;
  logic write_pin;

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
  logic do_hit;
  logic do_alloc;
  logic do_install;
  logic do_fill_drop;
  logic do_write_install;
  logic do_evict;
  logic do_flush_line;
  logic row_write;
  logic [CacheWays-1:0] row_valid_next;
  logic [CacheWays-1:0] row_filling_next;
  logic [CacheWays-1:0] row_dirty_next;
  logic [CacheWays-1:0] row_pinned_next;
  logic [PlruBits-1:0] row_plru_next;
  logic tag_write;
  logic attr_write;
  logic [WayIdxWidth-1:0] attr_way;
  logic [TreeIdWidth-1:0] attr_tree;
  logic [LevelWidth-1:0] attr_level;
  logic mshr_alloc;
  logic [NumRequesters-1:0] mshr_alloc_waiters;
  logic mshr_merge;
  logic mshr_attr;
  logic mshr_release;
  logic [WayIdxWidth-1:0] way_s1;
  logic [WayIdxWidth-1:0] victim_source_way;
  logic bank_read_s1;
  logic victim_read_s1;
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

  // Stage 2, bank access
  logic op_valid_s2;
  logic [LineIdxWidth-1:0] line_s2;
  logic bank_read_s2;
  logic victim_s2;
  logic [NodeIdWidth-1:0] victim_id_s2;
  logic rsp_valid_s2;
  fx_node_rsp_e rsp_outcome_s2;
  logic [RequesterWidth-1:0] rsp_requester_s2;
  logic count_hit_s2;
  logic count_write_s2;
  logic node_write_s2;
  logic fill_write_s2;
  logic [BankIdxWidth-1:0] fill_bank_s2;
  logic [BankBits-1:0] fill_data_s2;
  logic [BankIdxWidth-1:0] count_bank;
  fx_node_t count_node;
  logic [NumBanks-1:0] bank_ce;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][BankBits-1:0] bank_wdata;
  logic [NumBanks-1:0][BankBits-1:0] bank_rdata;

  // Stages 3 and 4, data register and output
  logic bank_read_s3;
  logic victim_s3;
  logic [NodeIdWidth-1:0] victim_id_s3;
  logic rsp_valid_s3;
  fx_node_rsp_e rsp_outcome_s3;
  logic [RequesterWidth-1:0] rsp_requester_s3;
  logic rsp_valid_s4;
  fx_node_rsp_e rsp_outcome_s4;
  logic [RequesterWidth-1:0] rsp_requester_s4;
  fx_node_t data_s4;
  logic wake_valid_s2;
  logic wake_valid_s3;
  logic wake_valid_q;
  fx_wake_t wake_s2;
  fx_wake_t wake_s3;
  fx_wake_t wake_q;
  logic wb_valid_q;
  fx_writeback_t wb_q;

  // Miss queue
  logic miss_queue_empty;
  logic miss_queue_full;
  logic [MshrIdxWidth-1:0] miss_queue_head;
  logic miss_shown_q;
  logic miss_pop;

  fx_nodecache_tree u_tree (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .search_cache_tree_read_valid (search_cache_tree_read_valid),
      .search_cache_tree_read_tree  (search_cache_tree_read_tree),
      .cache_search_tree_read       (cache_search_tree_read),
      .search_cache_path_write_valid(search_cache_path_write_valid),
      .search_cache_path_write      (search_cache_path_write),
      .upd_cache_tree_update_valid  (upd_cache_tree_update_valid),
      .upd_cache_tree_update        (upd_cache_tree_update),
      .fe_cache_tree_write_valid    (fe_cache_tree_write_valid),
      .fe_cache_tree_sel            (fe_cache_tree_sel),
      .fe_cache_tree_write          (fe_cache_tree_write),
      .cache_fe_tree_read           (cache_fe_tree_read),
      .tree_pin                     (tree_pin),
      .tree_height                  (tree_height)
  );


  // Fill words wait here so that the slot choice depends on flops only
  fx_nodecache_fifo #(
      .Depth(FillQueueDepth),
      .Width($bits(fx_fill_t))
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mem_cache_fill_valid && cache_mem_fill_ready),
      .push_data(mem_cache_fill),
      .pop      (take_fill_s0),
      .head_data(fill_queue_head),
      .empty    (fill_queue_empty),
      .full     (fill_queue_full)
  );

  assign cache_mem_fill_ready = !fill_queue_full;

  // Count-add and node write holding registers
  assign cache_upd_count_add_ready = !count_hold_q;
  assign cache_upd_write_ready = !write_hold_q;

  always_ff @(posedge clk) begin
    if (upd_cache_count_add_valid && cache_upd_count_add_ready) begin
      count_q <= upd_cache_count_add;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_cache_write_valid && cache_upd_write_ready) begin
      write_q <= upd_cache_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_hold_q   <= 1'b0;
      count_busy_q   <= 1'b0;
      count_parked_q <= 1'b0;
      count_mshr_q   <= '0;
    end else begin
      if ((upd_cache_count_add_valid && cache_upd_count_add_ready) || count_write_s2) begin
        count_hold_q <= !count_write_s2;
      end
      if (take_count_s0 || count_stop_s1 || count_write_s2) begin
        count_busy_q <= take_count_s0;
      end
      if (count_park_s1 || (fill_last_s1 && (op_fill_s1.mshr == count_mshr_q))) begin
        count_parked_q <= count_park_s1;
      end
      if (count_park_s1) begin
        count_mshr_q <= mshr_lookup_hit ? mshr_lookup_idx : mshr_free_idx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_hold_q   <= 1'b0;
      write_busy_q   <= 1'b0;
      write_parked_q <= 1'b0;
      write_mshr_q   <= '0;
    end else begin
      if ((upd_cache_write_valid && cache_upd_write_ready) || node_write_s2) begin
        write_hold_q <= !node_write_s2;
      end
      if (take_write_s0 || write_stop_s1 || node_write_s2) begin
        write_busy_q <= take_write_s0;
      end
      if (write_park_s1 || (fill_last_s1 && (op_fill_s1.mshr == write_mshr_q))) begin
        write_parked_q <= write_park_s1;
      end
      if (write_park_s1) begin
        write_mshr_q <= mshr_lookup_idx;
      end
    end
  end

  // Age of the two holding registers, so that a count-add and a node write
  // enter the pipeline in the order that they arrived
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_first_q <= 1'b0;
    end else begin
      if (count_write_s2) begin
        count_first_q <= 1'b0;
      end
      if (node_write_s2) begin
        count_first_q <= 1'b1;
      end
      if (upd_cache_write_valid && cache_upd_write_ready && !count_hold_q) begin
        count_first_q <= 1'b0;
      end
      if (upd_cache_count_add_valid && cache_upd_count_add_ready && !write_hold_q) begin
        count_first_q <= 1'b1;
      end
    end
  end

  // Flush walk, one set at a time
  assign wb_idle = !wb_valid_q && !victim_s2 && !victim_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_scan_q <= 1'b0;
      flush_busy_q <= 1'b0;
      flush_set_q  <= '0;
    end else begin
      if (fe_cache_flush_start) begin
        flush_scan_q <= 1'b1;
        flush_set_q  <= '0;
      end else if (flush_scan_q && (flush_dirty == '0) &&
                   !(op_valid_s1 && (op_kind_s1 == KindFlush))) begin
        flush_scan_q <= (flush_set_q != SetIdxWidth'(CacheSets - 1));
        flush_set_q  <= flush_set_q + 1'b1;
      end
      if (fe_cache_flush_start) begin
        flush_busy_q <= 1'b1;
      end else if (!flush_scan_q && wb_idle && !(op_valid_s1 && (op_kind_s1 == KindFlush))) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  assign cache_fe_flush_busy = flush_busy_q;

  // Slot choice. A count-add holds the slot two cycles after its read so
  // that no access to its line reads the bank before the add is written.
  assign take_count_write_s0 = op_valid_s2 && count_hit_s2;
  assign bubble_s0 = op_valid_s1 && (op_kind_s1 == KindCountRead);
  // The younger of a count-add and a node write to one node waits while the
  // older is parked, or it could reach the line in the cycle after the install.
  assign same_node = (count_q.id == write_q.id);
  assign count_gate = !(write_hold_q && write_parked_q && !count_first_q && same_node);
  assign write_gate = !(count_hold_q && count_parked_q && count_first_q && same_node);
  assign count_want = count_hold_q && !count_parked_q && !count_busy_q && count_gate;
  assign write_want = write_hold_q && !write_parked_q && !write_busy_q && write_gate;
  assign flush_want = flush_scan_q && (flush_dirty != '0) && wb_idle &&
      !(op_valid_s1 && (op_kind_s1 == KindFlush));

  // Hold node accesses back while a parked count-add or node write is being
  // released, so that it enters the pipeline ahead of later reads.
  assign release_block = op_valid_s1 && (op_kind_s1 == KindFill) && op_fill_s1.last &&
      (count_parked_q || write_parked_q);

  assign take_fill_s0 = !take_count_write_s0 && !bubble_s0 && !fill_queue_empty;
  assign take_count_s0 = !take_count_write_s0 && !bubble_s0 && fill_queue_empty && count_want &&
      (count_first_q || !write_want);
  assign take_write_s0 = !take_count_write_s0 && !bubble_s0 && fill_queue_empty && write_want &&
      (!count_first_q || !count_want);
  assign take_flush_s0 = !take_count_write_s0 && !bubble_s0 && fill_queue_empty &&
      !count_want && !write_want && flush_want;

  assign cache_search_req_ready = !take_count_write_s0 && !bubble_s0 && fill_queue_empty &&
      !count_want && !write_want && !flush_want && !release_block;
  assign search_accept_s0 = search_cache_req_valid && cache_search_req_ready;

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_kind_s1  <= KindRead;
    end else begin
      op_valid_s1 <= take_count_write_s0 || take_fill_s0 || take_count_s0 || take_write_s0 ||
          take_flush_s0 || search_accept_s0;
      if (take_count_write_s0) begin
        op_kind_s1 <= KindCountWrite;
      end else if (take_fill_s0) begin
        op_kind_s1 <= KindFill;
      end else if (take_count_s0) begin
        op_kind_s1 <= KindCountRead;
      end else if (take_write_s0) begin
        op_kind_s1 <= KindNodeWrite;
      end else if (take_flush_s0) begin
        op_kind_s1 <= KindFlush;
      end else if (search_accept_s0) begin
        op_kind_s1 <= KindRead;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_count_write_s0) begin
      op_id_s1  <= NodeIdWidth'(line_s2[LineIdxWidth-1:WayIdxWidth]);
      op_way_s1 <= line_s2[WayIdxWidth-1:0];
    end else if (take_fill_s0) begin
      op_id_s1  <= mshr_id[fill_queue_head.mshr];
      op_way_s1 <= mshr_way[fill_queue_head.mshr];
    end else if (take_count_s0) begin
      op_id_s1 <= count_q.id;
    end else if (take_write_s0) begin
      op_id_s1 <= write_q.id;
    end else if (take_flush_s0) begin
      op_id_s1  <= NodeIdWidth'(flush_set_q);
      op_way_s1 <= first_way(flush_dirty);
    end else if (search_accept_s0) begin
      op_id_s1 <= search_cache_req.id;
      op_requester_s1 <= search_cache_req.requester;
    end
  end

  always_ff @(posedge clk) begin
    if (take_fill_s0) begin
      op_fill_s1 <= fill_queue_head;
    end
  end

  // Line state
  assign set_s1 = op_id_s1[SetIdxWidth-1:0];
  assign tag_s1 = op_id_s1[NodeIdWidth-1:SetIdxWidth];

  fx_nodecache_tags u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_set        (set_s1),
      .read_valid      (row_valid),
      .read_filling    (row_filling),
      .read_dirty      (row_dirty),
      .read_pinned     (row_pinned),
      .read_tag        (row_tag),
      .read_tree       (row_tree),
      .read_level      (row_level),
      .read_plru       (row_plru),
      .flush_set       (flush_set_q),
      .flush_dirty     (flush_dirty),
      .write_valid     (row_write),
      .write_line_valid(row_valid_next),
      .write_filling   (row_filling_next),
      .write_dirty     (row_dirty_next),
      .write_pinned    (row_pinned_next),
      .write_plru      (row_plru_next),
      .tag_write_valid (tag_write),
      .tag_write_way   (way_s1),
      .tag_write_tag   (tag_s1),
      .attr_write_valid(attr_write),
      .attr_write_way  (attr_way),
      .attr_write_tree (attr_tree),
      .attr_write_level(attr_level)
  );

  fx_nodecache_mshr u_mshr (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_id      (op_id_s1),
      .lookup_hit     (mshr_lookup_hit),
      .lookup_idx     (mshr_lookup_idx),
      .free_valid     (mshr_free_valid),
      .free_idx       (mshr_free_idx),
      .slot_id        (mshr_id),
      .slot_way       (mshr_way),
      .slot_waiters   (mshr_waiters),
      .slot_tree      (mshr_tree),
      .slot_level     (mshr_level),
      .alloc_valid    (mshr_alloc),
      .alloc_idx      (mshr_free_idx),
      .alloc_id       (op_id_s1),
      .alloc_way      (victim_way),
      .alloc_waiters  (mshr_alloc_waiters),
      .merge_valid    (mshr_merge),
      .merge_idx      (mshr_lookup_idx),
      .merge_requester(op_requester_s1),
      .attr_valid     (mshr_attr),
      .attr_idx       (op_fill_s1.mshr),
      .attr_tree      (fill_tree),
      .attr_level     (fill_level),
      .release_valid  (mshr_release),
      .release_idx    (op_fill_s1.mshr)
  );

  // Tag compare, pin rule and victim choice
  always_comb begin
    for (int way = 0; way < CacheWays; way++) begin
      hit_ways[way] = row_valid[way] && (row_tag[way] == tag_s1);
      want_pin[way] = pin_rule(tree_pin[row_tree[way]], tree_height[row_tree[way]], row_level[way]);
    end
  end

  assign hit = |hit_ways;
  assign hit_way = first_way(hit_ways);
  assign pin_room = count_ones(row_pinned) < PinCountWidth'(MaxPinnedWays);
  assign eligible = ~row_pinned & ~row_filling;
  assign victim_valid = |eligible;
  assign victim_way = (|(eligible & ~row_valid)) ? first_way(
      eligible & ~row_valid
  ) : plru_victim(
      row_plru, eligible
  );
  assign victim_dirty = row_valid[victim_way] && row_dirty[victim_way];
  assign alloc_ok = mshr_free_valid && !miss_queue_full && victim_valid && (!victim_dirty || wb_idle);

  assign fill_tree = header_tree(op_fill_s1.data[$bits(fx_node_header_t)-1:0]);
  assign fill_level = header_level(op_fill_s1.data[$bits(fx_node_header_t)-1:0]);
  assign write_tree = write_q.node.header.tree;
  assign write_level = write_q.node.header.level;
  assign write_pin = pin_rule(tree_pin[write_tree], tree_height[write_tree], write_level);

  // Outcome of the slot in the tag compare stage
  always_comb begin
    do_hit = 1'b0;
    do_alloc = 1'b0;
    do_install = 1'b0;
    do_fill_drop = 1'b0;
    do_write_install = 1'b0;
    do_evict = 1'b0;
    do_flush_line = 1'b0;
    rsp_valid_s1 = 1'b0;
    rsp_outcome_s1 = RspRetry;
    mshr_merge = 1'b0;
    mshr_attr = 1'b0;
    mshr_release = 1'b0;
    mshr_alloc_waiters = '0;
    count_hit_s1 = 1'b0;
    count_stop_s1 = 1'b0;
    count_park_s1 = 1'b0;
    write_go_s1 = 1'b0;
    write_stop_s1 = 1'b0;
    write_park_s1 = 1'b0;
    fill_last_s1 = 1'b0;
    wake_valid_s1 = 1'b0;
    if (op_valid_s1) begin
      unique case (op_kind_s1)
        KindRead: begin
          rsp_valid_s1 = 1'b1;
          if (hit) begin
            rsp_outcome_s1 = RspHit;
            do_hit = 1'b1;
          end else if (mshr_lookup_hit) begin
            rsp_outcome_s1 = RspParked;
            mshr_merge = 1'b1;
          end else if (alloc_ok) begin
            rsp_outcome_s1 = RspParked;
            do_alloc = 1'b1;
            mshr_alloc_waiters = NumRequesters'(1) << op_requester_s1;
          end
        end
        KindFill: begin
          mshr_attr = (op_fill_s1.bank == '0);
          if (op_fill_s1.last) begin
            fill_last_s1 = 1'b1;
            mshr_release = 1'b1;
            wake_valid_s1 = (mshr_waiters[op_fill_s1.mshr] != '0);
            do_install = !op_fill_s1.error;
            do_fill_drop = op_fill_s1.error;
          end
        end
        KindCountRead: begin
          if (hit) begin
            count_hit_s1 = 1'b1;
            do_hit = 1'b1;
          end else begin
            count_stop_s1 = 1'b1;
            count_park_s1 = mshr_lookup_hit || alloc_ok;
            do_alloc = !mshr_lookup_hit && alloc_ok;
          end
        end
        KindNodeWrite: begin
          if (hit) begin
            write_go_s1 = 1'b1;
            do_hit = 1'b1;
          end else if (mshr_lookup_hit) begin
            write_stop_s1 = 1'b1;
            write_park_s1 = 1'b1;
          end else if (victim_valid && !victim_dirty) begin
            write_go_s1 = 1'b1;
            do_write_install = 1'b1;
          end else begin
            write_stop_s1 = 1'b1;
            do_evict = victim_valid && wb_idle;
          end
        end
        KindFlush: begin
          do_flush_line = row_valid[op_way_s1] && row_dirty[op_way_s1] && wb_idle;
        end
        default: begin
        end
      endcase
    end
  end

  assign attr_way = way_s1;

  // Row update
  always_comb begin
    row_write = do_hit || do_alloc || do_install || do_fill_drop || do_write_install ||
        do_evict || do_flush_line;
    row_valid_next = row_valid;
    row_filling_next = row_filling;
    row_dirty_next = row_dirty;
    row_pinned_next = row_pinned;
    row_plru_next = row_plru;
    tag_write = 1'b0;
    attr_write = 1'b0;
    attr_tree = write_tree;
    attr_level = write_level;
    mshr_alloc = 1'b0;
    bank_read_s1 = 1'b0;
    victim_read_s1 = 1'b0;
    victim_source_way = victim_way;
    way_s1 = op_way_s1;

    if (do_hit) begin
      way_s1 = hit_way;
      row_plru_next = plru_touch(row_plru, hit_way);
      bank_read_s1 = (op_kind_s1 != KindNodeWrite);
      if (op_kind_s1 == KindNodeWrite) begin
        attr_write = 1'b1;
        row_pinned_next[hit_way] = write_pin && (row_pinned[hit_way] || pin_room);
      end else begin
        row_pinned_next[hit_way] = want_pin[hit_way] && (row_pinned[hit_way] || pin_room);
      end
      if (op_kind_s1 != KindRead) begin
        row_dirty_next[hit_way] = 1'b1;
      end
    end

    if (do_alloc || do_write_install || do_evict) begin
      way_s1 = victim_way;
      victim_read_s1 = victim_dirty;
      row_valid_next[victim_way] = do_write_install;
      row_filling_next[victim_way] = do_alloc;
      row_dirty_next[victim_way] = do_write_install;
      row_pinned_next[victim_way] = do_write_install && write_pin && pin_room;
      if (!do_evict) begin
        row_plru_next = plru_touch(row_plru, victim_way);
        tag_write = 1'b1;
      end
      mshr_alloc = do_alloc;
      attr_write = do_write_install;
    end

    if (do_install || do_fill_drop) begin
      row_valid_next[op_way_s1] = do_install;
      row_filling_next[op_way_s1] = 1'b0;
      row_dirty_next[op_way_s1] = 1'b0;
      row_pinned_next[op_way_s1] = do_install && pin_room && pin_rule(
        tree_pin[mshr_tree[op_fill_s1.mshr]],
        tree_height[mshr_tree[op_fill_s1.mshr]],
        mshr_level[op_fill_s1.mshr]
      );
      attr_write = do_install;
      attr_tree = mshr_tree[op_fill_s1.mshr];
      attr_level = mshr_level[op_fill_s1.mshr];
    end

    if (do_flush_line) begin
      victim_source_way = op_way_s1;
      victim_read_s1 = 1'b1;
      row_dirty_next[op_way_s1] = 1'b0;
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
      bank_read_s2 <= 1'b0;
      victim_s2 <= 1'b0;
      rsp_valid_s2 <= 1'b0;
      count_hit_s2 <= 1'b0;
      count_write_s2 <= 1'b0;
      node_write_s2 <= 1'b0;
      fill_write_s2 <= 1'b0;
    end else begin
      op_valid_s2 <= op_valid_s1;
      bank_read_s2 <= bank_read_s1 || victim_read_s1;
      victim_s2 <= victim_read_s1;
      rsp_valid_s2 <= rsp_valid_s1;
      count_hit_s2 <= count_hit_s1;
      count_write_s2 <= op_valid_s1 && (op_kind_s1 == KindCountWrite);
      node_write_s2 <= write_go_s1;
      fill_write_s2 <= op_valid_s1 && (op_kind_s1 == KindFill);
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1) begin
      line_s2 <= {set_s1, way_s1};
      victim_id_s2 <= {row_tag[victim_source_way], set_s1};
      rsp_outcome_s2 <= rsp_outcome_s1;
      rsp_requester_s2 <= op_requester_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1 && (op_kind_s1 == KindFill)) begin
      fill_bank_s2 <= op_fill_s1.bank;
      fill_data_s2 <= op_fill_s1.data;
    end
  end

  // Count-add on the node read two slots before
  assign count_bank = BankIdxWidth'(({1'b0, count_q.entry} + 6'd2) >> 2);

  always_comb begin
    count_node = data_s4;
    count_node.header.count = data_s4.header.count + count_q.delta;
    count_node.entries[count_q.entry].value[ValueWidth-1-:CountWidth] =
        data_s4.entries[count_q.entry].value[ValueWidth-1-:CountWidth] + count_q.delta;
  end

  // Bank access
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_ce[bank] = bank_read_s2 || node_write_s2 ||
          (fill_write_s2 && (fill_bank_s2 == BankIdxWidth'(bank))) ||
          (count_write_s2 && ((bank == 0) || (count_bank == BankIdxWidth'(bank))));
      bank_we[bank] = fill_write_s2 || node_write_s2 || count_write_s2;
      if (fill_write_s2) begin
        bank_wdata[bank] = fill_data_s2;
      end else if (node_write_s2) begin
        bank_wdata[bank] = write_q.node[bank*BankBits+:BankBits];
      end else begin
        bank_wdata[bank] = count_node[bank*BankBits+:BankBits];
      end
    end
  end

  fx_nodecache_data u_data (
      .clk       (clk),
      .bank_ce   (bank_ce),
      .bank_we   (bank_we),
      .line      (line_s2),
      .bank_wdata(bank_wdata),
      .bank_rdata(bank_rdata)
  );

  // Stage 3 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_s3 <= 1'b0;
      victim_s3 <= 1'b0;
      rsp_valid_s3 <= 1'b0;
    end else begin
      bank_read_s3 <= bank_read_s2;
      victim_s3 <= victim_s2;
      rsp_valid_s3 <= rsp_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s2) begin
      victim_id_s3 <= victim_id_s2;
      rsp_outcome_s3 <= rsp_outcome_s2;
      rsp_requester_s3 <= rsp_requester_s2;
    end
  end

  // Data register and response
  always_ff @(posedge clk) begin
    if (bank_read_s3 && !victim_s3) begin
      data_s4 <= bank_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s4 <= 1'b0;
      rsp_outcome_s4 <= RspRetry;
      rsp_requester_s4 <= '0;
    end else begin
      rsp_valid_s4 <= rsp_valid_s3;
      if (rsp_valid_s3) begin
        rsp_outcome_s4   <= rsp_outcome_s3;
        rsp_requester_s4 <= rsp_requester_s3;
      end
    end
  end

  assign cache_search_rsp_valid = rsp_valid_s4;
  assign cache_search_rsp.requester = rsp_requester_s4;
  assign cache_search_rsp.outcome = rsp_outcome_s4;
  assign cache_search_rsp.node = data_s4;

  // Write-back buffer of one victim or flushed line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else if (victim_s3 || (cache_mem_wb_valid && mem_cache_wb_ready)) begin
      wb_valid_q <= victim_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (victim_s3) begin
      wb_q.id   <= victim_id_s3;
      wb_q.node <= bank_rdata;
    end
  end

  assign cache_mem_wb_valid = wb_valid_q;
  assign cache_mem_wb = wb_q;

  // Wake of the requesters parked on a finished fill. It travels down to the
  // output stage so that it follows the RspParked of a requester that merged
  // into the miss slot just before the install.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_s2 <= 1'b0;
      wake_valid_s3 <= 1'b0;
      wake_valid_q  <= 1'b0;
    end else begin
      wake_valid_s2 <= wake_valid_s1;
      wake_valid_s3 <= wake_valid_s2;
      wake_valid_q  <= wake_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (wake_valid_s1) begin
      wake_s2.error <= op_fill_s1.error;
      wake_s2.mask  <= mshr_waiters[op_fill_s1.mshr];
    end
  end

  always_ff @(posedge clk) begin
    if (wake_valid_s2) begin
      wake_s3 <= wake_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q <= '0;
    end else if (wake_valid_s3) begin
      wake_q <= wake_s3;
    end
  end

  assign cache_wake_valid = wake_valid_q;
  assign cache_wake = wake_q;

  // Misses in allocation order. A miss is not shown while a victim is on its
  // way to the memory unit, because a later miss on the victim's id must find
  // it in the write-back buffer.
  fx_nodecache_fifo #(
      .Depth(NumMshrs),
      .Width(MshrIdxWidth)
  ) u_miss_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mshr_alloc),
      .push_data(mshr_free_idx),
      .pop      (miss_pop),
      .head_data(miss_queue_head),
      .empty    (miss_queue_empty),
      .full     (miss_queue_full)
  );

  assign cache_mem_miss_valid = !miss_queue_empty && (miss_shown_q || wb_idle);
  assign cache_mem_miss.mshr = miss_queue_head;
  assign cache_mem_miss.id = mshr_id[miss_queue_head];
  assign miss_pop = cache_mem_miss_valid && mem_cache_miss_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_shown_q <= 1'b0;
    end else begin
      miss_shown_q <= cache_mem_miss_valid && !mem_cache_miss_ready;
    end
  end

endmodule
