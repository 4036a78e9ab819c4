// Assertions of the node cache, attached with bind
module fx_nodecache_checker
  import fx_pkg::*;
#(
    // Longest wait of a node request port with a valid request
    parameter int unsigned WaitBound = 36,
    // Wait after which a port is no longer passed by latched update reads
    parameter int unsigned WaitLimit = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                              search_cache_req_valid,
    input fx_node_req_t                      search_cache_req,
    input logic                              cache_search_req_ready,
    input logic                              cache_search_rsp_valid,
    input fx_node_rsp_t                      cache_search_rsp,
    input logic                              upd_cache_req_valid,
    input fx_node_req_t                      upd_cache_req,
    input logic                              cache_upd_req_ready,
    input logic                              cache_upd_rsp_valid,
    input fx_node_rsp_t                      cache_upd_rsp,
    input logic                              scan_cache_req_valid,
    input fx_node_req_t                      scan_cache_req,
    input logic                              cache_scan_req_ready,
    input logic                              cache_scan_rsp_valid,
    input fx_node_rsp_t                      cache_scan_rsp,
    input logic                              cache_wake_valid,
    input fx_wake_t                          cache_wake,
    input logic                              upd_cache_tree_update_valid,
    input fx_tree_update_t                   upd_cache_tree_update,
    input logic                              scan_cache_tree_update_valid,
    input fx_tree_update_t                   scan_cache_tree_update,
    input logic                              cache_mem_miss_valid,
    input fx_miss_t                          cache_mem_miss,
    input logic                              mem_cache_miss_ready,
    input logic                              cache_mem_wb_valid,
    input fx_writeback_t                     cache_mem_wb,
    input logic                              mem_cache_wb_ready,
    input logic                              mem_cache_inval_valid,
    input logic            [NodeIdWidth-1:0] mem_cache_inval_id,
    input logic                              cache_mem_inval_ready,
    input logic                              upd_cache_count_add_valid,
    input logic                              cache_upd_count_add_ready,
    input logic                              cache_upd_count_add_done,

    // Slot taken by an internal operation
    input logic slot_free_s0,

    // Miss slots and pinned ways
    input logic [ NumMshrs-1:0]                  mshr_valid,
    input logic [ NumMshrs-1:0][NodeIdWidth-1:0] mshr_id,
    input logic [CacheWays-1:0]                  line_pinned[CacheSets]
);

  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortUpdate = 0;
  localparam int unsigned PortScan = 1;
  localparam int unsigned PortSearch = 2;

  logic search_accept;
  logic [NumPorts-1:0] port_valid;
  logic [NumPorts-1:0] port_accept;
  logic [15:0] wait_q[NumPorts];
  logic upd_accept;
  logic scan_accept;
  logic [NumRequesters-1:0] rsp_parked_mask;
  logic [NumRequesters-1:0] wake_mask;
  logic [NumRequesters-1:0] parked_q;
  logic [NumRequesters-1:0] parked_left;
  logic mshr_duplicate;
  logic inval_accept;
  logic inval_mshr_open;
  logic pin_overflow;

  function automatic logic [NumRequesters-1:0] park_bit(input logic valid, input fx_node_rsp_t rsp);
    park_bit = (valid && (rsp.outcome == RspParked)) ? (NumRequesters'(1) << rsp.requester) : '0;
  endfunction

  assign search_accept = search_cache_req_valid && cache_search_req_ready;
  assign upd_accept = upd_cache_req_valid && cache_upd_req_ready;
  assign scan_accept = scan_cache_req_valid && cache_scan_req_ready;
  assign port_valid = {search_cache_req_valid, scan_cache_req_valid, upd_cache_req_valid};
  assign port_accept = {search_accept, scan_accept, upd_accept};
  assign rsp_parked_mask = park_bit(
      cache_search_rsp_valid, cache_search_rsp
  ) | park_bit(
      cache_upd_rsp_valid, cache_upd_rsp
  ) | park_bit(
      cache_scan_rsp_valid, cache_scan_rsp
  );
  assign wake_mask = cache_wake_valid ? cache_wake.mask : '0;
  assign parked_left = parked_q & ~wake_mask;

  // Requesters owed a wake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
    end else begin
      parked_q <= parked_left | rsp_parked_mask;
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

  a_upd_rsp_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_accept |-> ##4 (cache_upd_rsp_valid &&
                        (cache_upd_rsp.requester == $past(
      upd_cache_req.requester, 4
  ))));

  a_upd_rsp_only_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) cache_upd_rsp_valid |-> $past(
      upd_accept, 4
  ));

  a_scan_rsp_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_accept |-> ##4 (cache_scan_rsp_valid &&
                         (cache_scan_rsp.requester == $past(
      scan_cache_req.requester, 4
  ))));

  a_scan_rsp_only_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) cache_scan_rsp_valid |-> $past(
      scan_accept, 4
  ));

  // Ports served in round robin, after latched update reads
  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {upd_accept, scan_accept, search_accept}
  ));

  a_ready_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_upd_req_ready || cache_scan_req_ready || cache_search_req_ready) |-> slot_free_s0);

  a_free_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_free_s0 && (upd_cache_req_valid || scan_cache_req_valid || search_cache_req_valid) |->
      (upd_accept || scan_accept || search_accept));

  for (genvar waiting = 0; waiting < NumPorts; waiting++) begin : g_owed
    for (genvar served = 0; served < NumPorts; served++) begin : g_served
      if (waiting != served) begin : g_pair
        logic owed_q;

        // A port passed over for another is served before that one again
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            owed_q <= 1'b0;
          end else if (!port_valid[waiting] || port_accept[waiting]) begin
            owed_q <= 1'b0;
          end else if (port_accept[served]) begin
            owed_q <= 1'b1;
          end
        end

        // A latched update read may pass a port that has not waited out its limit
        if (served == PortUpdate) begin : g_latched
          a_round_robin :
          assert property (@(posedge clk) disable iff (!rst_n)
            owed_q && port_valid[waiting] && !(upd_cache_req.kind == AccessLatchedRead &&
            wait_q[waiting] < WaitLimit) |-> !port_accept[served]);
        end else begin : g_plain
          a_round_robin :
          assert property (@(posedge clk) disable iff (!rst_n)
            owed_q && port_valid[waiting] |-> !port_accept[served]);
        end
      end
    end
  end

  // Wait bound of every port
  for (genvar port = 0; port < NumPorts; port++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[port] <= '0;
      end else if (port_valid[port] && !port_accept[port]) begin
        wait_q[port] <= wait_q[port] + 1'b1;
      end else begin
        wait_q[port] <= '0;
      end
    end
  end

  // A latched update read loses a free slot only to a port that has waited out its limit
  a_latched_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_free_s0 && upd_cache_req_valid && upd_cache_req.kind == AccessLatchedRead && !upd_accept |->
      (search_cache_req_valid && wait_q[PortSearch] >= WaitLimit) ||
      (scan_cache_req_valid && wait_q[PortScan] >= WaitLimit));

  a_upd_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q[PortUpdate] <= WaitBound);

  a_scan_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q[PortScan] <= WaitBound);

  a_search_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q[PortSearch] <= WaitBound);

  // Requests of the update and scan engines
  a_upd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_req_valid && !cache_upd_req_ready |=> upd_cache_req_valid && $stable(
      upd_cache_req
  ));

  a_scan_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_cache_req_valid && !cache_scan_req_ready |=> scan_cache_req_valid && $stable(
      scan_cache_req
  ));

  a_upd_requester_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_req_valid |-> (upd_cache_req.requester >= RequesterWidth'(RequesterUpdateBase)) &&
                            (upd_cache_req.requester <= RequesterWidth'(RequesterModify)) &&
                            (upd_cache_req.kind == AccessLatchedRead));

  a_scan_requester_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_cache_req_valid |-> (scan_cache_req.requester >= RequesterWidth'(RequesterScansetBase)));

  // One tree is never changed by both engines in a cycle
  a_tree_change_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cache_tree_update_valid && scan_cache_tree_update_valid |->
      (upd_cache_tree_update.tree != scan_cache_tree_update.tree));

  // Wake bookkeeping
  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cache_search_rsp_valid, cache_upd_rsp_valid, cache_scan_rsp_valid}
  ));

  a_one_park_per_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_parked_mask & parked_left) == '0);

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

  // Count-adds are held one at a time, and each one taken is reported applied once
  logic count_owed_q;
  logic count_take;

  assign count_take = upd_cache_count_add_valid && cache_upd_count_add_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_owed_q <= 1'b0;
    end else if (count_take) begin
      count_owed_q <= 1'b1;
    end else if (cache_upd_count_add_done) begin
      count_owed_q <= 1'b0;
    end
  end

  a_count_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) count_take |-> !count_owed_q);
  a_count_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) cache_upd_count_add_done |-> count_owed_q);

endmodule
