// Assertions of the search pipeline, bound into fx_search
module fx_search_checker
  import fx_pkg::*;
  import fx_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                   disp_search_start_valid,
    input fx_start_t                              disp_search_start,
    input logic                                   search_disp_start_ready,
    input logic                                   search_disp_result_valid,
    input fx_result_t                             search_disp_result,
    input logic                                   disp_search_result_ready,
    input logic                                   search_cache_tree_read_valid,
    input logic                 [TreeIdWidth-1:0] search_cache_tree_read_tree,
    input logic                                   search_cache_req_valid,
    input fx_node_req_t                           search_cache_req,
    input logic                                   cache_search_req_ready,
    input logic                                   cache_search_rsp_valid,
    input fx_node_rsp_t                           cache_search_rsp,
    input logic                                   cache_wake_valid,
    input fx_wake_t                               cache_wake,
    input logic                 [NumContexts-1:0] issue_grant,
    input logic                 [NumContexts-1:0] result_grant,
    input logic                                   compare_valid_q,
    input logic                 [NodeEntries-1:0] compare_take,
    input logic                                   update_valid,
    input fx_search_update_t                      update,
    input logic                 [            7:0] update_opcode,
    input logic                                   update_beyond,
    input logic                                   update_header_ok,
    input logic                 [NodeIdWidth-1:0] update_right,
    input logic                                   search_fe_tree_fault,
    input logic                                   search_cache_path_write_valid,
    input logic                                   publish_read_valid,
    input fx_search_ctx_state_e                   ctx_state_q                  [NumContexts],
    input logic                 [NumContexts-1:0] search_mem_pass_active,
    input logic                 [NumContexts-1:0][TreeIdWidth-1:0] search_mem_pass_tree,
    input logic                                   tree_valid,
    input logic                 [ CtxIdWidth-1:0] tree_ctx,
    input logic                 [NodeIdWidth-1:0] tree_start_id,
    input fx_tree_read_t                          cache_search_tree_read,
    input logic                                   pass_leaf_write,
    input fx_pass_level_t                         pass_leaf_level
);

  // A testbench that hands in a tree breaking the hand-in rules clears this,
  // because tree readers then restart or step right too. The top-level tests
  // of such trees have no handle on the checker, so their names on the
  // command line clear it.
  bit   hand_in_rules_kept = 1'b1;

  initial begin
    if ($test$plusargs("TEST=tree_fault") || $test$plusargs("TEST=pred_right_link")) hand_in_rules_kept = 1'b0;
  end

  logic start_fire;
  logic result_fire;
  logic req_fire;
  logic reader_race;

  assign start_fire = disp_search_start_valid && search_disp_start_ready;
  assign result_fire = search_disp_result_valid && disp_search_result_ready;
  assign req_fire = search_cache_req_valid && cache_search_req_ready;
  assign reader_race = update_valid && hand_in_rules_kept &&
      !(update_opcode inside {OpSearch, OpInsert, OpDelete}) &&
      ((update.action == ActRestart) || update_beyond);

  // Commands in flight per context
  logic [NumContexts-1:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (start_fire) busy_q[disp_search_start.ctx] <= 1'b1;
      if (result_fire) busy_q[search_disp_result.ctx] <= 1'b0;
    end
  end

  // Handshakes
  start_opcode_a :
  assert property (@(posedge clk) disable iff (!rst_n) disp_search_start_valid |-> fx_is_search_op(
      disp_search_start.opcode
  ) || (disp_search_start.opcode inside {OpInsert, OpDelete}));

  start_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_fire |-> !busy_q[disp_search_start.ctx]);

  result_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_disp_result_valid |-> busy_q[search_disp_result.ctx]);

  result_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_disp_result_valid |-> !search_disp_result.changed && !search_disp_result.replaced);

  result_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_disp_result_valid && !disp_search_result_ready |=>
      search_disp_result_valid && $stable(
      search_disp_result
  ));

  req_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_cache_req_valid && !cache_search_req_ready |=>
      search_cache_req_valid && $stable(
      search_cache_req
  ));

  req_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_cache_req_valid |-> search_cache_req.requester < RequesterWidth'(NumContexts));

  logic restart_pending;

  always_comb begin
    restart_pending = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_state_q[c] == CtxRestart) restart_pending = 1'b1;
    end
  end

  // The tree table read index leaves a register, one cycle after the start
  tree_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_fire |=> search_cache_tree_read_valid &&
      (search_cache_tree_read_tree == $past(disp_search_start.tree_a)));

  tree_read_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_cache_tree_read_valid |-> $past(start_fire || publish_read_valid) ||
      $past(restart_pending));

  // Cache answers four cycles after each accepted access
  rsp_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> ##4 cache_search_rsp_valid);

  rsp_requester_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire |-> ##4 cache_search_rsp.requester == $past(
      search_cache_req.requester, 4
  ));

  rsp_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) cache_search_rsp_valid |-> $past(
      req_fire, 4
  ));

  // Arbitration
  issue_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));

  result_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(result_grant));

  // Keys in a node increase, so the compare vector is a run of ones from entry 0
  compare_run_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_valid_q |-> ((compare_take + NodeEntries'(1)) & compare_take) == '0);

  // Tree readers run without writers of their tree
  reader_race_a :
  assert property (@(posedge clk) disable iff (!rst_n) !reader_race);

  // Failed node checks per context and pass, and the largest count seen
  logic        [CheckWidth:0] checks_q     [NumContexts];
  logic                       failed_check;
  int unsigned                checks_most;

  assign failed_check = update_valid &&
      (!update_header_ok || (update_beyond && (update_right == NodeNone)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumContexts; c++) checks_q[c] <= '0;
      checks_most <= 0;
    end else begin
      if (start_fire) checks_q[disp_search_start.ctx] <= '0;
      if (failed_check) begin
        checks_q[update.ctx] <= checks_q[update.ctx] + 1'b1;
        if (checks_q[update.ctx] + 1 > checks_most) checks_most <= checks_q[update.ctx] + 1;
      end
    end
  end

  final
    $display(
        "SEARCH largest count of failed node checks in one pass: %0d (limit %0d)",
        checks_most,
        RestartLimit
    );

  restart_below_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      failed_check && (checks_q[update.ctx] < (CheckWidth + 1)'(RestartLimit - 1)) |->
      (update.action == ActRestart) && !update.fault);

  fault_at_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      failed_check && (checks_q[update.ctx] == (CheckWidth + 1)'(RestartLimit - 1)) |->
      update.fault);

  fault_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update.fault |-> failed_check && (update.action == ActResult) &&
      (update.status == StatusMemError) && (update.key == '0) && (update.value == '0) &&
      !update.path_publish && !update.path_write && !update.tally);

  fault_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) search_fe_tree_fault == $past(
      update_valid && update.fault
  ));

  // The cache drops a path write that meets a tree read, and the read of a
  // write-back reaches the port one cycle after its request
  publish_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_cache_path_write_valid |-> !$past(publish_read_valid));

  // Every selected node belongs to a context with an access in flight
  update_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> ctx_state_q[update.ctx] == CtxIssued);

  // Wakes only for parked contexts, or one parked in the same cycle
  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
    wake_parked_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        cache_wake_valid && cache_wake.mask[c] |-> (ctx_state_q[c] == CtxParked) ||
        (cache_search_rsp_valid && (cache_search_rsp.outcome == RspParked) &&
         (cache_search_rsp.requester == RequesterWidth'(c))));

    // The wake test reads the state register, so only a wake moves a parked
    // context
    parked_stays_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_state_q[c] == CtxParked) && !(cache_wake_valid && cache_wake.mask[c]) |=>
        ctx_state_q[c] == CtxParked);

    idle_free_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !busy_q[c] && !(start_fire && (disp_search_start.ctx == CtxIdWidth'(c))) |->
        ctx_state_q[c] == CtxFree);
  end

  // The limbo masks take a context by the tree of its pass, so that tree holds
  // for the whole pass
  for (genvar c = 0; c < NumContexts; c++) begin : g_pass_tree
    a_pass_tree_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        search_mem_pass_active[c] && $past(search_mem_pass_active[c]) |->
        $stable(search_mem_pass_tree[c]));
  end

  // First pass paths for the update engine. We note how each pass began and
  // whether it stepped right, apart from the pipeline's own flags, and hold
  // every leaf row that claims a root start to them.
  logic [NumContexts-1:0]                   shadow_cached_q;
  logic [NumContexts-1:0]                   shadow_busy_q;
  logic [NumContexts-1:0][VersionWidth-1:0] shadow_version_q;
  logic [NumContexts-1:0][  LevelWidth-1:0] shadow_top_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_cached_q <= '1;
      shadow_busy_q <= '1;
      shadow_version_q <= '0;
      shadow_top_q <= '0;
    end else begin
      if (tree_valid) begin
        shadow_cached_q[tree_ctx] <= tree_start_id != cache_search_tree_read.tree.root;
        shadow_busy_q[tree_ctx] <= cache_search_tree_read.tree.busy != '0;
        shadow_version_q[tree_ctx] <= cache_search_tree_read.tree.version;
        shadow_top_q[tree_ctx] <= LevelWidth'(cache_search_tree_read.tree.height - HeightWidth'(1));
      end
      if (update_valid && (update.action == ActRight)) begin
        shadow_cached_q[update.ctx] <= 1'b1;
      end
    end
  end

  a_pass_rooted :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_leaf_write && pass_leaf_level.rooted |->
      !shadow_cached_q[update.ctx] && (pass_leaf_level.top == shadow_top_q[update.ctx]));
  a_pass_version :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_leaf_write |-> (pass_leaf_level.version == shadow_version_q[update.ctx]) &&
      (pass_leaf_level.busy == shadow_busy_q[update.ctx]));
  c_pass_rooted :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_leaf_write && pass_leaf_level.rooted && !pass_leaf_level.busy);

endmodule

bind fx_search fx_search_checker u_fx_search_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .disp_search_start_valid      (disp_search_start_valid),
    .disp_search_start            (disp_search_start),
    .search_disp_start_ready      (search_disp_start_ready),
    .search_disp_result_valid     (search_disp_result_valid),
    .search_disp_result           (search_disp_result),
    .disp_search_result_ready     (disp_search_result_ready),
    .search_cache_tree_read_valid (search_cache_tree_read_valid),
    .search_cache_tree_read_tree  (search_cache_tree_read_tree),
    .search_cache_req_valid       (search_cache_req_valid),
    .search_cache_req             (search_cache_req),
    .cache_search_req_ready       (cache_search_req_ready),
    .cache_search_rsp_valid       (cache_search_rsp_valid),
    .cache_search_rsp             (cache_search_rsp),
    .cache_wake_valid             (cache_wake_valid),
    .cache_wake                   (cache_wake),
    .issue_grant                  (issue_grant),
    .result_grant                 (result_grant),
    .compare_valid_q              (compare_valid_q),
    .compare_take                 (compare_q.take),
    .update_valid                 (update_valid),
    .update                       (update),
    .update_opcode                (u_select.select_q.issue.opcode),
    .update_beyond                (u_select.select_q.beyond),
    .update_header_ok             (u_select.select_q.header_ok),
    .update_right                 (u_select.select_q.right),
    .search_fe_tree_fault         (tree_fault_q),
    .search_cache_path_write_valid(search_cache_path_write_valid),
    .publish_read_valid           (publish_read_valid),
    .ctx_state_q                  (ctx_state_q),
    .search_mem_pass_active       (search_mem_pass_active),
    .search_mem_pass_tree         (search_mem_pass_tree),
    .tree_valid                   (tree_valid),
    .tree_ctx                     (tree_ctx),
    .tree_start_id                (tree_data.id),
    .cache_search_tree_read       (cache_search_tree_read),
    .pass_leaf_write              (u_pass.leaf_done),
    .pass_leaf_level              (u_pass.write_level)
);
