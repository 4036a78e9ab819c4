// Assertions of the node cache, attached with bind
module fx_nodecache_checker
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            search_cache_req_valid,
    input fx_node_req_t                    search_cache_req,
    input logic                            cache_search_req_ready,
    input logic                            cache_search_rsp_valid,
    input fx_node_rsp_t                    cache_search_rsp,
    input logic                            cache_wake_valid,
    input fx_wake_t                        cache_wake,
    input logic                            cache_mem_miss_valid,
    input fx_miss_t                        cache_mem_miss,
    input logic                            mem_cache_miss_ready,
    input logic                            cache_mem_wb_valid,
    input fx_writeback_t                   cache_mem_wb,
    input logic                            mem_cache_wb_ready,
    input logic                            mem_cache_inval_valid,
    input logic          [NodeIdWidth-1:0] mem_cache_inval_id,
    input logic                            cache_mem_inval_ready,

    // Miss slots and pinned ways
    input logic [ NumMshrs-1:0]                  mshr_valid,
    input logic [ NumMshrs-1:0][NodeIdWidth-1:0] mshr_id,
    input logic [CacheWays-1:0]                  line_pinned[CacheSets]
);

  logic search_accept;
  logic rsp_parked;
  logic [NumRequesters-1:0] wake_mask;
  logic [NumRequesters-1:0] parked_q;
  logic [NumRequesters-1:0] parked_left;
  logic mshr_duplicate;
  logic inval_accept;
  logic inval_mshr_open;
  logic pin_overflow;

  assign search_accept = search_cache_req_valid && cache_search_req_ready;
  assign rsp_parked = cache_search_rsp_valid && (cache_search_rsp.outcome == RspParked);
  assign wake_mask = cache_wake_valid ? cache_wake.mask : '0;
  assign parked_left = parked_q & ~wake_mask;

  // Requesters owed a wake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
    end else begin
      parked_q <= parked_left |
          (rsp_parked ? (NumRequesters'(1) << cache_search_rsp.requester) : '0);
    end
  end

  // Invariants of the slot and line state
  always_comb begin
    mshr_duplicate = 1'b0;
    for (int first = 0; first < NumMshrs; first++) begin
      for (int second = first + 1; second < NumMshrs; second++) begin
        if (mshr_valid[first] && mshr_valid[second] && (mshr_id[first] == mshr_id[second])) begin
          mshr_duplicate = 1'b1;
        end
      end
    end
    inval_mshr_open = 1'b0;
    for (int slot = 0; slot < NumMshrs; slot++) begin
      if (mshr_valid[slot] && (mshr_id[slot] == mem_cache_inval_id)) begin
        inval_mshr_open = 1'b1;
      end
    end
    pin_overflow = 1'b0;
    for (int set = 0; set < CacheSets; set++) begin
      if ($countones(line_pinned[set]) > MaxPinnedWays) begin
        pin_overflow = 1'b1;
      end
    end
  end

  // Response timing
  a_rsp_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    search_accept |-> ##4 (cache_search_rsp_valid &&
                           (cache_search_rsp.requester == $past(
      search_cache_req.requester, 4
  ))));

  a_rsp_only_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) cache_search_rsp_valid |-> $past(
      search_accept, 4
  ));

  // Wake bookkeeping
  a_one_park_per_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_parked |-> !parked_left[cache_search_rsp.requester]);

  a_wake_only_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_wake_valid |-> ((cache_wake.mask & ~parked_q) == '0));

  a_wake_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_wake_valid |-> (cache_wake.mask != '0));

  // Miss slots and pins
  a_mshr_unique_id :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_duplicate);

  a_pinned_ways_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !pin_overflow);

  // Outgoing handshakes
  a_miss_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_mem_miss_valid && !mem_cache_miss_ready |=>
      cache_mem_miss_valid && $stable(
      cache_mem_miss
  ));

  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_mem_wb_valid && !mem_cache_wb_ready |=> cache_mem_wb_valid && $stable(
      cache_mem_wb
  ));

  // Invalidation
  assign inval_accept = mem_cache_inval_valid && cache_mem_inval_ready;

  a_inval_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_cache_inval_valid && !cache_mem_inval_ready |=> mem_cache_inval_valid && $stable(
      mem_cache_inval_id
  ));

  a_inval_no_open_miss :
  assert property (@(posedge clk) disable iff (!rst_n) inval_accept |-> !inval_mshr_open);

  a_inval_no_pending_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
    inval_accept |-> !(cache_mem_wb_valid && (cache_mem_wb.id == mem_cache_inval_id)));

  a_miss_slot_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    cache_mem_miss_valid |-> mshr_valid[cache_mem_miss.mshr] &&
                             (mshr_id[cache_mem_miss.mshr] == cache_mem_miss.id));

endmodule
