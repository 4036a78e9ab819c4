// Assertions of the scan and set engine, bound into fx_scanset
module fx_scanset_checker
  import fx_pkg::*;
  import fx_scanset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              disp_scan_start_valid,
    // Only some fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_start_t                         disp_scan_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              scan_disp_start_ready,
    input logic                              scan_disp_result_valid,
    input fx_result_t                        scan_disp_result,
    input logic                              disp_scan_result_ready,
    input logic                              scan_cache_tree_update_valid,
    // Only some fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_tree_update_t                   scan_cache_tree_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              scan_cache_req_valid,
    input fx_node_req_t                      scan_cache_req,
    input logic                              cache_scan_req_ready,
    input logic                              cache_scan_rsp_valid,
    // Only some fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_node_rsp_t                      cache_scan_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              scan_mem_out_valid,
    input fx_scan_write_t                    scan_mem_out,
    input logic                              mem_scan_out_ready,
    input logic                              mem_scan_out_done_valid,
    input logic                              scan_mem_node_valid,
    input fx_writeback_t                     scan_mem_node,
    input logic                              mem_scan_node_ready,
    input logic                              mem_scan_node_idle,
    input logic                              scan_mem_reserve_valid,
    input logic                              mem_scan_reserve_ok,
    input logic                              scan_mem_unreserve_valid,
    input logic            [NodeIdWidth-1:0] scan_mem_unreserve_count,
    input logic                              scan_mem_alloc_valid,
    input logic                              mem_scan_alloc_ready,
    input logic                              fatal,
    input logic                              tree_fault,

    input fx_scanset_ctl_e                     ctl_state_q,
    input logic                                set_op_q,
    input logic              [TreeIdWidth-1:0] tree_out_q,
    input logic              [ NumStreams-1:0] leaf_data_valid,
    input logic              [ NumStreams-1:0] leaf_valid,
    input logic              [  FillWidth-1:0] leaf_fill,
    input logic              [ NumStreams-1:0] fetch_error,
    input logic              [ NumStreams-1:0] fetch_fault,
    input logic              [ NumStreams-1:0] stream_failed,
    input logic                                merge_error_q,
    input logic                                merge_fault_q,
    input fx_entry_t         [ NumStreams-1:0] head,
    input logic              [ NumStreams-1:0] current_valid_q,
    input logic              [ NumStreams-1:0] ahead_valid_q,
    input logic              [ NumStreams-1:0] head_valid,
    input logic              [ NumStreams-1:0] pop,
    input logic                                stream_start,
    input logic                                merge_take,
    input logic              [   KeyWidth-1:0] merge_out_key,
    input fx_scanset_build_e                   build_state_q,
    input logic              [NodeIdWidth-1:0] build_alloc_count_q,
    input logic              [NodeIdWidth-1:0] plan_total_q,
    input logic              [ CountWidth-1:0] plan_items
);

  logic start_fire;
  logic result_fire;
  logic req_fire;
  logic out_fire;
  logic node_fire;
  logic alloc_fire;

  assign start_fire = disp_scan_start_valid && scan_disp_start_ready;
  assign result_fire = scan_disp_result_valid && disp_scan_result_ready;
  assign req_fire = scan_cache_req_valid && cache_scan_req_ready;
  assign out_fire = scan_mem_out_valid && mem_scan_out_ready;
  assign node_fire = scan_mem_node_valid && mem_scan_node_ready;
  assign alloc_fire = scan_mem_alloc_valid && mem_scan_alloc_ready;

  // One operation at a time, one result per start
  logic                  busy_q;
  logic [CtxIdWidth-1:0] ctx_q;
  logic [          31:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      ctx_q   <= '0;
      beats_q <= '0;
    end else begin
      if (start_fire) begin
        busy_q <= 1'b1;
        ctx_q  <= disp_scan_start.ctx;
      end else if (result_fire) begin
        busy_q <= 1'b0;
      end
      unique case ({
        out_fire, mem_scan_out_done_valid
      })
        2'b10:   beats_q <= beats_q + 32'd1;
        2'b01:   beats_q <= beats_q - 32'd1;
        default: beats_q <= beats_q;
      endcase
    end
  end

  start_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> !busy_q);

  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_disp_start_ready |-> !busy_q);

  result_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_disp_result_valid |-> busy_q && (scan_disp_result.ctx == ctx_q));

  result_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_disp_result_valid && !disp_scan_result_ready |=>
      scan_disp_result_valid && $stable(
      scan_disp_result
  ));

  result_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_disp_result_valid |-> !scan_disp_result.replaced &&
      (!scan_disp_result.changed || (set_op_q && (scan_disp_result.status == StatusOk))));

  result_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_disp_result_valid && (scan_disp_result.status != StatusOk) |->
      (scan_disp_result.key == '0) && (scan_disp_result.value == '0));

  scan_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_disp_result_valid && !set_op_q |->
      (scan_disp_result.status inside {StatusOk, StatusMemError, StatusInvalid}));

  // Node accesses
  req_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_cache_req_valid && !cache_scan_req_ready |=>
      scan_cache_req_valid && $stable(
      scan_cache_req
  ));

  req_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_cache_req_valid |-> (scan_cache_req.requester >= RequesterWidth'(RequesterScansetBase)) &&
      (scan_cache_req.kind == AccessRead));

  rsp_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> ##4 cache_scan_rsp_valid);

  rsp_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) cache_scan_rsp_valid |-> $past(req_fire, 4));

  rsp_requester_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire |-> ##4 cache_scan_rsp.requester == $past(
      scan_cache_req.requester, 4
  ));

  // Streams never drop a leaf and pop only a present head
  leaf_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leaf_valid & current_valid_q & ahead_valid_q) == '0);

  // A read error ends the stream's leaves and is reported only while the
  // stream has nothing left to give
  error_last_leaf_a :
  assert property (@(posedge clk) disable iff (!rst_n) (leaf_valid & fetch_error) == '0);

  error_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      merge_error_q
  ) |-> $past(
      stream_failed != '0
  ) && !stream_start);

  failed_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stream_failed & (head_valid | current_valid_q | ahead_valid_q)) == '0);

  pop_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0);

  // Node checks: the checked fill follows the entries by one cycle, a failed
  // check is a kind of read error, and the tree fault comes only with a
  // MEM_ERROR result whose failed stream ended in a check
  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    leaf_fill_after_data_a :
    assert property (@(posedge clk) disable iff (!rst_n) leaf_valid[s] |-> $past(
        leaf_data_valid[s]
    ));

    fault_is_error_a :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_fault[s] |-> fetch_error[s]);
  end

  leaf_fill_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leaf_valid != '0) |-> leaf_fill <= FillWidth'(NodeEntries));

  merge_fault_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      merge_fault_q
  ) |-> $rose(
      merge_error_q
  ) && $past(
      (stream_failed & fetch_fault) != '0
  ));

  tree_fault_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_fault |-> scan_disp_result_valid && (scan_disp_result.status == StatusMemError) &&
      $past(
      merge_fault_q
  ));

  result_tree_fault_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      scan_disp_result_valid
  ) && (scan_disp_result.status == StatusMemError) && $past(
      merge_error_q && merge_fault_q
  ) |-> tree_fault);

  // Each stream pops strictly increasing keys, whatever the tree holds
  logic [NumStreams-1:0]               pop_prev_valid_q;
  logic [NumStreams-1:0][KeyWidth-1:0] pop_prev_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_prev_valid_q <= '0;
    end else if (stream_start) begin
      pop_prev_valid_q <= '0;
    end else begin
      pop_prev_valid_q <= pop_prev_valid_q | pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (pop[s]) begin
        pop_prev_key_q[s] <= head[s].key;
      end
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_pop
    pop_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[s] && pop_prev_valid_q[s] |-> head[s].key > pop_prev_key_q[s]);
  end

  // The high fences of the leaves a stream accepts strictly increase, so a
  // right-link cycle can never be followed twice round
  logic [NumStreams-1:0]               leaf_seen_q;
  logic [NumStreams-1:0]               leaf_top_q;
  logic [NumStreams-1:0][KeyWidth-1:0] leaf_high_q;
  logic                                arrival_top_q;
  logic [  KeyWidth-1:0]               arrival_high_q;

  always_ff @(posedge clk) begin
    if (leaf_data_valid != '0) begin
      arrival_top_q  <= cache_scan_rsp.node.header.flags.high_inf;
      arrival_high_q <= cache_scan_rsp.node.header.high_fence;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_seen_q <= '0;
      leaf_top_q  <= '0;
    end else if (stream_start) begin
      leaf_seen_q <= '0;
      leaf_top_q  <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (leaf_valid[s] && (leaf_fill != '0)) begin
          leaf_seen_q[s] <= 1'b1;
          leaf_top_q[s]  <= arrival_top_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (leaf_valid[s] && (leaf_fill != '0)) begin
        leaf_high_q[s] <= arrival_high_q;
      end
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_chain
    chain_rise_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        leaf_valid[s] && (leaf_fill != '0) && leaf_seen_q[s] |->
        !leaf_top_q[s] && (arrival_top_q || (arrival_high_q > leaf_high_q[s])));
  end

  // Scan output
  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_out_valid && !mem_scan_out_ready |=> scan_mem_out_valid && $stable(
      scan_mem_out
  ));

  out_align_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_out_valid |-> (scan_mem_out.addr[BeatAddrShift-1:0] == '0) &&
      (scan_mem_out.strb inside {32'h0000_ffff, 32'hffff_0000, 32'hffff_ffff}));

  out_scan_only_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_mem_out_valid |-> !set_op_q);

  out_response_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_scan_out_done_valid |-> (beats_q != '0) || out_fire);

  out_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) beats_q < 32'd128);

  out_drained_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_disp_result_valid |-> (beats_q == '0) && !scan_mem_out_valid);

  // Output tree
  node_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_node_valid && !mem_scan_node_ready |=> scan_mem_node_valid && $stable(
      scan_mem_node
  ));

  node_header_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_node_valid |-> set_op_q && (scan_mem_node.node.header.tree == tree_out_q) &&
      (scan_mem_node.node.header.fill != '0) &&
      (scan_mem_node.node.header.fill <= FillWidth'(NodeEntries)) &&
      !scan_mem_node.node.header.flags.dead && (scan_mem_node.id != NodeNone));

  alloc_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_alloc_valid && !mem_scan_alloc_ready |=> scan_mem_alloc_valid);

  alloc_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> build_alloc_count_q < plan_total_q);

  // One request, and nothing else sent while its answer is on the way
  reserve_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_reserve_valid |=> !scan_mem_reserve_valid && !scan_mem_unreserve_valid);

  unreserve_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_unreserve_valid |-> (scan_mem_unreserve_count != '0) &&
      (scan_mem_unreserve_count == plan_total_q - build_alloc_count_q));

  build_used_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_cache_tree_update_valid |-> build_alloc_count_q == plan_total_q);

  // Publish after every node write has its response
  publish_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_cache_tree_update_valid |-> set_op_q && mem_scan_node_idle && !scan_mem_node_valid &&
      scan_cache_tree_update.set_root && (scan_cache_tree_update.tree == tree_out_q) &&
      !scan_cache_tree_update.begin_change && !scan_cache_tree_update.end_change);

  publish_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_cache_tree_update_valid |=> scan_disp_result_valid && scan_disp_result.changed &&
      (scan_disp_result.value == ValueWidth'(plan_items)));

  // The answer is taken exactly one cycle after the request, and only then
  reserve_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_mem_reserve_valid |=> ctl_state_q == CtlReserve ##1
      ctl_state_q == ($past(mem_scan_reserve_ok) ? CtlBuild : CtlResult));
  reserve_leave_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(ctl_state_q == CtlReserve) && ctl_state_q != CtlReserve |-> $past(
      scan_mem_reserve_valid, 2
  ));

  // A building pass that ends in an error halts the engine if it took nodes
  fatal_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |-> $past(
      ctl_state_q == CtlAbort
  ) && scan_disp_result_valid && (scan_disp_result.status == StatusMemError) &&
      (build_alloc_count_q != '0));

  abort_fatal_a :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_state_q == CtlResult) && $past(
      ctl_state_q == CtlAbort
  ) && (build_alloc_count_q != '0) |-> fatal);

  // Merged keys strictly increase within a pass
  logic                merge_prev_valid_q;
  logic [KeyWidth-1:0] merge_prev_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_prev_valid_q <= 1'b0;
    end else if (stream_start) begin
      merge_prev_valid_q <= 1'b0;
    end else if (merge_take) begin
      merge_prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_take) begin
      merge_prev_key_q <= merge_out_key;
    end
  end

  merge_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_take && merge_prev_valid_q |-> merge_out_key > merge_prev_key_q);

  // Every merged key of the second pass reaches the builder
  logic [CountWidth-1:0] built_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      built_q <= '0;
    end else if (stream_start) begin
      built_q <= '0;
    end else if (merge_take && (ctl_state_q == CtlBuild)) begin
      built_q <= built_q + CountWidth'(1);
    end
  end

  build_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_cache_tree_update_valid |-> built_q == plan_items);

  node_in_build_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_fire |-> (ctl_state_q inside {CtlBuild, CtlFinish, CtlAbort}));

  build_states_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (build_state_q != BuildIdle) && (build_state_q != BuildDone) && (build_state_q != BuildRun) |->
      (ctl_state_q inside {CtlBuild, CtlFinish, CtlAbort}));

endmodule

bind fx_scanset fx_scanset_checker u_fx_scanset_checker (
    .clk(clk),
    .rst_n(rst_n),
    .disp_scan_start_valid(disp_scan_start_valid),
    .disp_scan_start(disp_scan_start),
    .scan_disp_start_ready(scan_disp_start_ready),
    .scan_disp_result_valid(scan_disp_result_valid),
    .scan_disp_result(scan_disp_result),
    .disp_scan_result_ready(disp_scan_result_ready),
    .scan_cache_tree_update_valid(scan_cache_tree_update_valid),
    .scan_cache_tree_update(scan_cache_tree_update),
    .scan_cache_req_valid(scan_cache_req_valid),
    .scan_cache_req(scan_cache_req),
    .cache_scan_req_ready(cache_scan_req_ready),
    .cache_scan_rsp_valid(cache_scan_rsp_valid),
    .cache_scan_rsp(cache_scan_rsp),
    .scan_mem_out_valid(scan_mem_out_valid),
    .scan_mem_out(scan_mem_out),
    .mem_scan_out_ready(mem_scan_out_ready),
    .mem_scan_out_done_valid(mem_scan_out_done_valid),
    .scan_mem_node_valid(scan_mem_node_valid),
    .scan_mem_node(scan_mem_node),
    .mem_scan_node_ready(mem_scan_node_ready),
    .mem_scan_node_idle(mem_scan_node_idle),
    .scan_mem_reserve_valid(scan_mem_reserve_valid),
    .mem_scan_reserve_ok(mem_scan_reserve_ok),
    .scan_mem_unreserve_valid(scan_mem_unreserve_valid),
    .scan_mem_unreserve_count(scan_mem_unreserve_count),
    .scan_mem_alloc_valid(scan_mem_alloc_valid),
    .mem_scan_alloc_ready(mem_scan_alloc_ready),
    .fatal(scan_fe_fatal.modify_read_error),
    .tree_fault(scan_fe_tree_fault),
    .ctl_state_q(state_q),
    .set_op_q(set_op_q),
    .tree_out_q(op_q.tree_out),
    .leaf_data_valid(leaf_data_valid),
    .leaf_valid(leaf_valid),
    .leaf_fill(leaf_fill),
    .fetch_error(fetch_error),
    .fetch_fault(fetch_fault),
    .stream_failed(stream_failed),
    .merge_error_q(merge_error_q),
    .merge_fault_q(merge_fault_q),
    .head(head),
    .current_valid_q({g_stream[1].u_stream.current_valid_q, g_stream[0].u_stream.current_valid_q}),
    .ahead_valid_q({g_stream[1].u_stream.ahead_valid_q, g_stream[0].u_stream.ahead_valid_q}),
    .head_valid(head_valid),
    .pop(pop),
    .stream_start(stream_start),
    .merge_take(merge_out_valid_q && merge_out_ready),
    .merge_out_key(merge_out_q.key),
    .build_state_q(u_build.state_q),
    .build_alloc_count_q(build_alloc_count_q),
    .plan_total_q(plan_total_q),
    .plan_items(plan_items_q[0])
);
