// Tag compare stage of the node cache. It registers the slot granted in stage
// 0, compares the tags and miss slots of its set, picks a victim and decides
// every line and miss-slot change of the cycle. Victims skip pinned, filling,
// young and held ways.
module fx_nodecache_decide
  import fx_pkg::*;
#(
    localparam int unsigned TagBits = NodeIdWidth - SetIdxWidth,
    localparam int unsigned PlruBits = CacheWays - 1,
    localparam int unsigned NumLines = CacheSets * CacheWays,
    localparam int unsigned LineIdxWidth = $clog2(NumLines)
) (
    input logic clk,
    input logic rst_n,

    // Slot grants of stage 0 and their payloads
    input logic                                           take_count_write_s0,
    input logic                                           take_fill_s0,
    input logic                                           take_count_s0,
    input logic                                           take_write_s0,
    input logic                                           take_flush_s0,
    input logic                                           take_inval_s0,
    input logic                                           read_accept_s0,
    input logic                                           read_behind_s0,
    input logic     [  LineIdxWidth-1:0]                  count_line_s0,
    input fx_fill_t                                       fill_head_s0,
    input logic     [      NumMshrs-1:0][NodeIdWidth-1:0] mshr_id,
    input logic     [      NumMshrs-1:0][WayIdxWidth-1:0] mshr_way,
    input logic     [   NodeIdWidth-1:0]                  count_id_s0,
    input logic     [   NodeIdWidth-1:0]                  write_id_s0,
    input logic     [   SetIdxWidth-1:0]                  flush_set_s0,
    input logic     [     CacheWays-1:0]                  flush_dirty_s0,
    input logic     [   NodeIdWidth-1:0]                  inval_id_s0,
    input logic     [   NodeIdWidth-1:0]                  read_id_s0,
    input logic     [RequesterWidth-1:0]                  read_requester_s0,

    // Set state and miss slots
    input logic [  CacheWays-1:0]                    row_valid,
    input logic [  CacheWays-1:0]                    row_filling,
    input logic [  CacheWays-1:0]                    row_dirty,
    input logic [  CacheWays-1:0]                    row_pinned,
    input logic [  CacheWays-1:0]                    row_young,
    input logic [  CacheWays-1:0]                    row_held,
    input logic [  CacheWays-1:0][      TagBits-1:0] row_tag,
    input logic [  CacheWays-1:0][  TreeIdWidth-1:0] row_tree,
    input logic [  CacheWays-1:0][   LevelWidth-1:0] row_level,
    input logic [   PlruBits-1:0]                    row_plru,
    input logic [   NumTrees-1:0]                    tree_pin,
    input logic [   NumTrees-1:0][  HeightWidth-1:0] tree_height,
    input logic                                      mshr_lookup_hit,
    input logic                                      mshr_free_valid,
    input logic [   NumMshrs-1:0][NumRequesters-1:0] mshr_waiters,
    input logic [   NumMshrs-1:0][  TreeIdWidth-1:0] mshr_tree,
    input logic [   NumMshrs-1:0][   LevelWidth-1:0] mshr_level,
    input logic                                      wb_idle,
    input logic                                      miss_queue_full,
    input logic [TreeIdWidth-1:0]                    write_tree,
    input logic [ LevelWidth-1:0]                    write_level,

    // Slot granted in stage 0, for the row RAM of the tags
    output logic                   op_take_s0,
    output logic [SetIdxWidth-1:0] op_set_s0,

    // Slot of the tag compare stage
    output logic                          op_valid_s1,
    output logic     [   NodeIdWidth-1:0] op_id_s1,
    output logic     [RequesterWidth-1:0] op_requester_s1,
    output fx_fill_t                      fill_s1,
    output logic     [   SetIdxWidth-1:0] set_s1,
    output logic     [     CacheSets-1:0] set_select_s1,
    output logic                          same_set_s1,
    output logic     [       TagBits-1:0] tag_s1,
    output logic                          fill_slot_s1,
    output logic                          count_read_slot_s1,
    output logic                          count_write_slot_s1,
    output logic                          flush_slot_s1,
    output logic                          inval_slot_s1,

    // Row update
    output logic                     row_write,
    output logic [    CacheWays-1:0] row_valid_next,
    output logic [    CacheWays-1:0] row_filling_next,
    output logic [    CacheWays-1:0] row_dirty_next,
    output logic [    CacheWays-1:0] row_pinned_next,
    output logic [    CacheWays-1:0] row_young_set,
    output logic [    CacheWays-1:0] row_young_clear,
    output logic [     PlruBits-1:0] row_plru_next,
    output logic                     tag_write,
    output logic [  WayIdxWidth-1:0] way_s1,
    output logic                     attr_write,
    output logic [  TreeIdWidth-1:0] attr_tree,
    output logic [   LevelWidth-1:0] attr_level,
    output logic                     mshr_alloc,
    output logic [  WayIdxWidth-1:0] mshr_alloc_way,
    output logic [NumRequesters-1:0] mshr_alloc_waiters,
    output logic                     mshr_merge,
    output logic                     mshr_attr,
    output logic [  TreeIdWidth-1:0] mshr_attr_tree,
    output logic [   LevelWidth-1:0] mshr_attr_level,
    output logic                     mshr_release,

    // Outcome
    output logic                           bank_read_s1,
    output logic                           victim_read_s1,
    output logic         [WayIdxWidth-1:0] victim_way_s1,
    output logic                           rsp_valid_s1,
    output fx_node_rsp_e                   rsp_outcome_s1,
    output logic                           count_hit_s1,
    output logic                           count_stop_s1,
    output logic                           count_park_s1,
    output logic                           write_go_s1,
    output logic                           write_stop_s1,
    output logic                           write_park_s1,
    output logic                           fill_last_s1,
    output logic                           wake_valid_s1,
    output logic                           inval_done_s1,
    output logic                           inval_wait_s1,
    output logic                           line_drop_s1,
    output logic         [WayIdxWidth-1:0] hit_way_s1,
    output logic         [WayIdxWidth-1:0] fill_way_s1
);

  localparam int unsigned PinCountWidth = $clog2(CacheWays + 1);

  typedef enum logic [2:0] {
    KindRead = 3'd0,
    KindFill = 3'd1,
    KindCountRead = 3'd2,
    KindCountWrite = 3'd3,
    KindNodeWrite = 3'd4,
    KindFlush = 3'd5,
    KindInval = 3'd6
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

  kind_e op_kind_s1;
  logic read_behind_s1;
  logic [NodeIdWidth-1:0] op_id_s0;
  logic [WayIdxWidth-1:0] op_way_s1;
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
  logic write_pin;
  logic fill_pin;
  logic [WayIdxWidth-1:0] victim_source_way;

  logic do_hit;
  logic do_alloc;
  logic do_install;
  logic do_fill_drop;
  logic do_write_install;
  logic do_evict;
  logic do_flush_line;
  logic do_inval;

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_kind_s1 <= KindRead;
      read_behind_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= op_take_s0;
      read_behind_s1 <= read_accept_s0 && read_behind_s0;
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
      end else if (take_inval_s0) begin
        op_kind_s1 <= KindInval;
      end else begin
        op_kind_s1 <= KindRead;
      end
    end
  end

  // Node id of the granted slot
  always_comb begin
    op_id_s0 = read_id_s0;
    if (take_count_write_s0) begin
      op_id_s0 = NodeIdWidth'(count_line_s0[LineIdxWidth-1:WayIdxWidth]);
    end else if (take_fill_s0) begin
      op_id_s0 = mshr_id[fill_head_s0.mshr];
    end else if (take_count_s0) begin
      op_id_s0 = count_id_s0;
    end else if (take_write_s0) begin
      op_id_s0 = write_id_s0;
    end else if (take_flush_s0) begin
      op_id_s0 = NodeIdWidth'(flush_set_s0);
    end else if (take_inval_s0) begin
      op_id_s0 = inval_id_s0;
    end
  end

  assign op_set_s0 = op_id_s0[SetIdxWidth-1:0];
  assign op_take_s0 = take_count_write_s0 || take_fill_s0 || take_count_s0 || take_write_s0 ||
      take_flush_s0 || take_inval_s0 || read_accept_s0;

  // The set is also kept one-hot, so that each select bit of the set read
  // drives one set's row instead of the whole read multiplexer
  // Whether the next slot reads the set that this slot may write, so the
  // row bypass needs no set compare behind the flops
  always_ff @(posedge clk) begin
    same_set_s1 <= (op_id_s0[SetIdxWidth-1:0] == set_s1);
  end

  // Taken every cycle, since the grant of a node request is late and the
  // stage 1 state is only used with op_valid_s1
  always_ff @(posedge clk) begin
    op_id_s1 <= op_id_s0;
    set_select_s1 <= CacheSets'(1) << op_id_s0[SetIdxWidth-1:0];
  end

  always_ff @(posedge clk) begin
    if (take_count_write_s0) begin
      op_way_s1 <= count_line_s0[WayIdxWidth-1:0];
    end else if (take_fill_s0) begin
      op_way_s1 <= mshr_way[fill_head_s0.mshr];
    end else if (take_flush_s0) begin
      op_way_s1 <= first_way(flush_dirty_s0);
    end
  end

  always_ff @(posedge clk) begin
    op_requester_s1 <= read_requester_s0;
  end

  always_ff @(posedge clk) begin
    if (take_fill_s0) begin
      fill_s1 <= fill_head_s0;
    end
  end

  assign set_s1 = op_id_s1[SetIdxWidth-1:0];
  assign tag_s1 = op_id_s1[NodeIdWidth-1:SetIdxWidth];
  assign fill_slot_s1 = op_valid_s1 && (op_kind_s1 == KindFill);
  assign count_read_slot_s1 = op_valid_s1 && (op_kind_s1 == KindCountRead);
  assign count_write_slot_s1 = op_valid_s1 && (op_kind_s1 == KindCountWrite);
  assign flush_slot_s1 = op_valid_s1 && (op_kind_s1 == KindFlush);
  assign inval_slot_s1 = op_valid_s1 && (op_kind_s1 == KindInval);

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
  // A held way that is no longer valid was just invalidated, and its hold
  // ends in this cycle
  assign eligible = ~row_pinned & ~row_filling & ~row_young & ~(row_held & row_valid);
  assign victim_valid = |eligible;
  assign victim_way = (|(eligible & ~row_valid)) ? first_way(
      eligible & ~row_valid
  ) : plru_victim(
      row_plru, eligible
  );
  assign victim_dirty = row_valid[victim_way] && row_dirty[victim_way];
  assign alloc_ok = mshr_free_valid && !miss_queue_full && victim_valid && (!victim_dirty || wb_idle);

  assign mshr_attr_tree = header_tree(fill_s1.data[$bits(fx_node_header_t)-1:0]);
  assign mshr_attr_level = header_level(fill_s1.data[$bits(fx_node_header_t)-1:0]);
  assign write_pin = pin_rule(tree_pin[write_tree], tree_height[write_tree], write_level);
  assign fill_pin = pin_rule(
      tree_pin[mshr_tree[fill_s1.mshr]],
      tree_height[mshr_tree[fill_s1.mshr]],
      mshr_level[fill_s1.mshr]
  );

  // Outcome of the slot
  always_comb begin
    do_hit = 1'b0;
    do_alloc = 1'b0;
    do_install = 1'b0;
    do_fill_drop = 1'b0;
    do_write_install = 1'b0;
    do_evict = 1'b0;
    do_flush_line = 1'b0;
    do_inval = 1'b0;
    rsp_valid_s1 = 1'b0;
    rsp_outcome_s1 = RspRetry;
    mshr_merge = 1'b0;
    mshr_attr = 1'b0;
    mshr_release = 1'b0;
    count_hit_s1 = 1'b0;
    count_stop_s1 = 1'b0;
    count_park_s1 = 1'b0;
    write_go_s1 = 1'b0;
    write_stop_s1 = 1'b0;
    write_park_s1 = 1'b0;
    fill_last_s1 = 1'b0;
    wake_valid_s1 = 1'b0;
    inval_done_s1 = 1'b0;
    inval_wait_s1 = 1'b0;
    if (op_valid_s1) begin
      unique case (op_kind_s1)
        KindRead: begin
          rsp_valid_s1 = 1'b1;
          if (read_behind_s1) begin
            rsp_outcome_s1 = RspRetry;
          end else if (hit) begin
            rsp_outcome_s1 = RspHit;
            do_hit = 1'b1;
          end else if (mshr_lookup_hit) begin
            rsp_outcome_s1 = RspParked;
            mshr_merge = 1'b1;
          end else if (alloc_ok) begin
            rsp_outcome_s1 = RspParked;
            do_alloc = 1'b1;
          end
        end
        KindFill: begin
          mshr_attr = (fill_s1.bank == '0);
          if (fill_s1.last) begin
            fill_last_s1 = 1'b1;
            mshr_release = 1'b1;
            wake_valid_s1 = (mshr_waiters[fill_s1.mshr] != '0);
            do_install = !fill_s1.error;
            do_fill_drop = fill_s1.error;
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
        KindInval: begin
          // An open miss slot or a write-back on its way holds the
          // invalidation back, because the node could come back from either.
          inval_wait_s1 = mshr_lookup_hit;
          inval_done_s1 = !mshr_lookup_hit && wb_idle;
          do_inval = inval_done_s1 && hit;
        end
        default: begin
        end
      endcase
    end
  end

  // Row update
  always_comb begin
    row_write = do_hit || do_alloc || do_install || do_fill_drop || do_write_install ||
        do_evict || do_flush_line || do_inval;
    row_valid_next = row_valid;
    row_filling_next = row_filling;
    row_dirty_next = row_dirty;
    row_pinned_next = row_pinned;
    row_young_set = '0;
    row_young_clear = '0;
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
      row_pinned_next[op_way_s1] = do_install && pin_room && fill_pin;
      row_young_set[op_way_s1] = do_install;
      attr_write = do_install;
      attr_tree = mshr_tree[fill_s1.mshr];
      attr_level = mshr_level[fill_s1.mshr];
    end

    if (do_flush_line) begin
      victim_source_way = op_way_s1;
      victim_read_s1 = 1'b1;
      row_dirty_next[op_way_s1] = 1'b0;
    end

    // The dropped line's data is dead, so a dirty one is not written back
    if (do_inval) begin
      row_valid_next[hit_way]  = 1'b0;
      row_dirty_next[hit_way]  = 1'b0;
      row_pinned_next[hit_way] = 1'b0;
      row_young_clear[hit_way] = 1'b1;
    end
  end

  // The waiters of a new slot depend on the kind only, so they are ready early
  assign mshr_alloc_waiters = (op_kind_s1 == KindRead) ? (NumRequesters'(1) << op_requester_s1) :
      '0;
  assign mshr_alloc_way = victim_way;
  assign line_drop_s1 = do_inval;
  assign hit_way_s1 = hit_way;
  assign fill_way_s1 = op_way_s1;
  assign victim_way_s1 = victim_source_way;

endmodule
