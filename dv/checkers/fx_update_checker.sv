// Assertions of the update engine, attached with bind
module fx_update_checker
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            disp_upd_start_valid,
    input logic            upd_disp_start_ready,
    input logic            upd_disp_result_valid,
    input fx_result_t      upd_disp_result,
    input logic            disp_upd_result_ready,
    input logic            upd_cache_req_valid,
    input fx_node_req_t    upd_cache_req,
    input logic            cache_upd_req_ready,
    input logic            upd_cache_count_add_valid,
    input fx_count_add_t   upd_cache_count_add,
    input logic            cache_upd_count_add_ready,
    input logic            upd_cache_write_valid,
    input fx_node_write_t  upd_cache_write,
    input logic            cache_upd_write_ready,
    input logic            upd_cache_tree_update_valid,
    input fx_tree_update_t upd_cache_tree_update,
    input logic            upd_mem_alloc_valid,
    input logic            mem_upd_alloc_ready,
    input logic            upd_mem_free_valid,
    input logic [NodeIdWidth-1:0] upd_mem_free_id,
    input logic            mem_upd_free_ready,
    input logic            upd_mem_reserve_valid,
    input logic [NodeIdWidth-1:0] upd_mem_reserve_count,
    input logic            upd_mem_unreserve_valid,
    input logic [NodeIdWidth-1:0] upd_mem_unreserve_count,
    input logic            upd_fe_tree_fault,
    input logic            upd_mem_limbo_reserve_valid,

    input logic [2:0]                    reserve_slot,
    input logic [2:0]                    limbo_slot,
    input logic [NumUpdateSlots-1:0]     reserve_asked,
    input logic [NumUpdateSlots-1:0]     reserve_answered,
    input logic [NumUpdateSlots-1:0]     limbo_asked,
    input logic [NumUpdateSlots-1:0]     limbo_answered,
    input logic [NumUpdateSlots-1:0]     grant_reserve,
    input logic [NumUpdateSlots-1:0]     grant_unreserve,
    input logic [NumUpdateSlots-1:0]     grant_limbo,
    input logic [NumUpdateSlots-1:0]     grant_limbo_return,

    input logic                          try_granted,
    input logic [NumUpdateSlots-1:0]     leaf_held,
    input logic [NumUpdateSlots-1:0][NodeIdWidth-1:0] leaf_key,
    input logic                          release_valid,
    input logic [2:0]                    release_slot,
    input logic                          try_valid,
    input logic [2:0]                    try_slot,
    input logic                          count_valid_q,
    input logic [2:0]                    count_slot_q,
    input logic [NumUpdateSlots-1:0]     count_busy,
    input logic [NumUpdateSlots-1:0][MaxHeight-1:0] count_left,
    input logic                          cache_upd_count_add_done,
    input logic                          count_held_q,
    input logic                          req_valid_q,

    input logic [NumUpdateSlots-1:0]     tlatch_held,
    input logic [NumUpdateSlots-1:0]     tlatch_held_exclusive,
    input logic [NumUpdateSlots-1:0]     tlatch_held_local,
    input logic [NumUpdateSlots-1:0]     tlatch_held_named,
    input logic [NumUpdateSlots-1:0][TreeIdWidth-1:0] tlatch_tree,
    input logic [NumUpdateSlots-1:0][NodeIdWidth-1:0] tlatch_parent,
    input logic [NumUpdateSlots-1:0]     tlatch_release,
    input logic [NumUpdateSlots-1:0][TreeIdWidth-1:0] slot_tree,
    input logic                          leaf_write,
    input logic [2:0]                    leaf_write_slot,

    input logic [NumUpdateSlots-1:0]     free_slot,
    input logic [NumUpdateSlots-1:0]     want_limbo,
    input logic [NumUpdateSlots-1:0]     want_result,
    input logic [NumUpdateSlots-1:0]     grant_result,
    input logic [NumUpdateSlots-1:0][RestartCountWidth-1:0] restarts,
    input logic                          result_load,
    input logic                          handoff_valid,
    input logic [2:0]                    handoff_slot,
    input logic [NodeIdWidth-1:0]        try_key,

    input logic                          mod_busy,
    input logic [2:0]                    token_slot,
    input logic                          mod_write_valid,
    input fx_node_write_t                mod_write,
    input logic                          mod_write_ready,
    input logic                          mod_result_valid,
    input fx_update_result_t             mod_result,
    input logic                          mod_result_ready,
    input logic [2:0]                    mod_write_mask,
    input logic [2:0]                    mod_root_plan,

    input logic [NumUpdateSlots-1:0]     pass_reuse,
    input fx_tree_read_t                 cache_upd_tree_read,
    input logic                          pass_row_valid,
    input logic [2:0]                    pass_row_slot,
    input logic [LevelWidth-1:0]         pass_row_level,
    input fx_pass_level_t                pass_row,
    input logic [NumUpdateSlots-1:0]     own_reuse,
    input logic [NumUpdateSlots-1:0]     own_skip,
    input logic [NumUpdateSlots-1:0]     rest_skip,
    input logic [NumUpdateSlots-1:0][NodeIdWidth-1:0] rest_child
);

  // Root plans of the structural engine that depend on the datapath result
  localparam logic [2:0] PlanRootCollapse = 3'd2;
  localparam logic [2:0] PlanRootEmpty = 3'd3;

  // A leaf latch has one holder, an exclusive tree latch holder is alone on its
  // tree, a local holder meets no unnamed shared one, and a local holder and a
  // local or named shared one of one tree name different level-1 nodes
  logic leaf_alone;
  logic tree_alone;
  logic [NumUpdateSlots-1:0] tlatch_shared;
  logic [NumUpdateSlots-1:0] tlatch_structural;

  always_comb begin
    for (int s = 0; s < NumUpdateSlots; s++) begin
      tlatch_shared[s] = tlatch_held[s] && !tlatch_held_exclusive[s] && !tlatch_held_local[s];
      tlatch_structural[s] = tlatch_held[s] && (tlatch_held_exclusive[s] || tlatch_held_local[s]);
    end
  end

  always_comb begin
    leaf_alone = 1'b1;
    tree_alone = 1'b1;
    for (int s = 0; s < NumUpdateSlots; s++) begin
      for (int t = 0; t < NumUpdateSlots; t++) begin
        if (s != t && leaf_held[s] && leaf_held[t] && leaf_key[s] == leaf_key[t]) begin
          leaf_alone = 1'b0;
        end
        if (s != t && tlatch_held[s] && tlatch_held[t] && tlatch_tree[s] == tlatch_tree[t] &&
            (tlatch_held_exclusive[s] || tlatch_held_exclusive[t] ||
             ((tlatch_held_local[s] || tlatch_held_local[t]) &&
              ((tlatch_parent[s] == tlatch_parent[t]) ||
               (tlatch_shared[s] && !tlatch_held_named[s]) ||
               (tlatch_shared[t] && !tlatch_held_named[t]))))) begin
          tree_alone = 1'b0;
        end
      end
    end
  end

  // Handshakes hold their payload until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_req_valid && !cache_upd_req_ready |=> upd_cache_req_valid && $stable(upd_cache_req));
  a_count_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_count_add_valid && !cache_upd_count_add_ready |=>
      upd_cache_count_add_valid && $stable(upd_cache_count_add));
  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_write_valid && !cache_upd_write_ready |=>
      upd_cache_write_valid && $stable(upd_cache_write));
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_alloc_valid && !mem_upd_alloc_ready |=> upd_mem_alloc_valid);
  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_free_valid && !mem_upd_free_ready |=> upd_mem_free_valid && $stable(upd_mem_free_id));
  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_disp_result_valid && !disp_upd_result_ready |=>
      upd_disp_result_valid && $stable(upd_disp_result));

  // Requests name update slots or the structural engine, and latched reads
  a_req_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_req_valid |-> upd_cache_req.requester >= RequesterWidth'(RequesterUpdateBase) &&
      upd_cache_req.requester <= RequesterWidth'(RequesterModify) &&
      upd_cache_req.kind == AccessLatchedRead);
  a_count_delta :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_count_add_valid |-> upd_cache_count_add.delta == CountWidth'(1) ||
      upd_cache_count_add.delta == '1);
  a_reserve_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_reserve_valid |-> upd_mem_reserve_count != '0);
  a_unreserve_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_mem_unreserve_valid |-> upd_mem_unreserve_count != '0);
  // Reserve answers reach exactly the slot that asked, one cycle after its request
  a_reserve_answer_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_reserve == ($past(upd_mem_reserve_valid) ? NumUpdateSlots'(1) << $past(reserve_slot) :
      '0));
  a_limbo_answer_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_limbo == ($past(upd_mem_limbo_reserve_valid) ? NumUpdateSlots'(1) << $past(limbo_slot) :
      '0));

  // No slot sends a request that depends on its open answer
  a_reserve_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reserve_asked & reserve_answered) == '0 &&
      (grant_unreserve & (reserve_asked | reserve_answered)) == '0);
  a_limbo_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (limbo_asked & limbo_answered) == '0 &&
      (grant_limbo_return & (limbo_asked | limbo_answered)) == '0);

  a_tree_update_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_tree_update_valid |-> $onehot({upd_cache_tree_update.set_root,
      upd_cache_tree_update.begin_change, upd_cache_tree_update.end_change}));

  // Latches
  a_leaf_latch_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_alone);
  a_tree_latch_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) tree_alone);
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> leaf_held[release_slot]);
  a_try_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      try_valid |-> !leaf_held[try_slot] && tlatch_shared[try_slot]);
  a_tree_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tlatch_release & ~tlatch_held) == '0);

  // A leaf latch only under its slot's shared tree latch, on the slot's own tree
  logic [NumUpdateSlots-1:0] leaf_outside;
  logic [NumUpdateSlots-1:0] tree_mismatch;

  always_comb begin
    for (int s = 0; s < NumUpdateSlots; s++) begin
      leaf_outside[s] = leaf_held[s] && !tlatch_shared[s];
      tree_mismatch[s] = tlatch_held[s] && (tlatch_tree[s] != slot_tree[s]);
    end
  end

  a_leaf_under_shared :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_outside == '0);
  a_tree_latch_own_tree :
  assert property (@(posedge clk) disable iff (!rst_n) tree_mismatch == '0);

  // Count-adds are issued under the tree latch and applied before it goes
  logic [NumUpdateSlots-1:0] release_owing;

  always_comb begin
    for (int s = 0; s < NumUpdateSlots; s++) begin
      release_owing[s] = tlatch_release[s] && (count_busy[s] || count_left[s] != '0);
    end
  end

  a_count_add_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q |-> tlatch_held[count_slot_q]);
  a_count_applied_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_owing == '0);
  a_count_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_upd_count_add_done |-> count_held_q);

  // The port's copy of the request valid never leaves the arbitration's
  a_request_valid_copy :
  assert property (@(posedge clk) disable iff (!rst_n) upd_cache_req_valid == req_valid_q);

  // Node reads and writes of a slot need the right latch mode
  a_read_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_req_valid |-> ((upd_cache_req.requester == RequesterWidth'(RequesterModify)) ?
      mod_busy && tlatch_structural[token_slot] :
      tlatch_held[upd_cache_req.requester - RequesterWidth'(RequesterUpdateBase)]));
  a_leaf_write_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_write && cache_upd_write_ready |->
      (leaf_held[leaf_write_slot] && leaf_key[leaf_write_slot] == upd_cache_write.id) ||
      tlatch_structural[leaf_write_slot]);
  a_structure_write_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_write_valid |-> tlatch_structural[token_slot]);
  a_tree_update_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_tree_update_valid |-> mod_busy && tlatch_structural[token_slot]);

  // Under a local latch the engine changes only the parent it names and the
  // leaves below it: no new root, no node above level 1, and no level-1 node
  // other than the parent
  a_local_no_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_tree_update_valid && tlatch_held_local[token_slot] |->
      !upd_cache_tree_update.set_root);
  a_local_write_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_write_valid && tlatch_held_local[token_slot] |->
      (mod_write.node.header.level == '0) ||
      (mod_write.node.header.level == LevelWidth'(1) && mod_write.id == tlatch_parent[token_slot]));

  // A local holder never writes a leaf that a shared holder has latched, by a
  // split or by a leaf edit
  logic local_on_latched;
  logic local_edit_on_latched;

  always_comb begin
    local_on_latched = 1'b0;
    local_edit_on_latched = 1'b0;
    for (int s = 0; s < NumUpdateSlots; s++) begin
      if (3'(s) != token_slot && leaf_held[s] && leaf_key[s] == mod_write.id) begin
        local_on_latched = 1'b1;
      end
      if (3'(s) != leaf_write_slot && leaf_held[s] && leaf_key[s] == upd_cache_write.id) begin
        local_edit_on_latched = 1'b1;
      end
    end
  end

  a_local_leaf_unlatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_write_valid && tlatch_held_local[token_slot] |-> !local_on_latched);
  a_local_edit_unlatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_write && cache_upd_write_ready && tlatch_held_local[leaf_write_slot] |->
      !local_edit_on_latched);

  // No count-add goes to the parent that another slot holds locally, whose
  // image the engine may be rebuilding
  logic count_on_local;

  always_comb begin
    count_on_local = 1'b0;
    for (int s = 0; s < NumUpdateSlots; s++) begin
      if (3'(s) != count_slot_q && tlatch_held[s] && tlatch_held_local[s] &&
          tlatch_parent[s] == upd_cache_count_add.id) begin
        count_on_local = 1'b1;
      end
    end
  end

  a_count_local_parent :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cache_count_add_valid |-> !count_on_local);

  // Results
  a_no_space_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_disp_result_valid && upd_disp_result.status == StatusNoSpace |->
      upd_disp_result.key == '0 && upd_disp_result.value == '0 && !upd_disp_result.changed);

  // Restarts of the second pass stop at the limit, and only a give-up reports MEM_ERROR
  logic restarts_bounded;
  logic result_give_up;

  always_comb begin
    restarts_bounded = 1'b1;
    result_give_up = 1'b0;
    for (int s = 0; s < NumUpdateSlots; s++) begin
      if (restarts[s] > RestartCountWidth'(RestartLimit)) restarts_bounded = 1'b0;
      if (grant_result[s] && restarts[s] == RestartCountWidth'(RestartLimit)) result_give_up = 1'b1;
    end
  end

  a_restarts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) restarts_bounded);
  a_give_up_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_load && grant_result != '0 |=> upd_disp_result_valid &&
      (upd_fe_tree_fault == $past(result_give_up)) &&
      ((upd_disp_result.status == StatusMemError) == $past(result_give_up)));
  a_give_up_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_disp_result_valid && upd_disp_result.status == StatusMemError |->
      upd_disp_result.key == '0 && upd_disp_result.value == '0 && !upd_disp_result.changed &&
      !upd_disp_result.replaced);
  a_tree_fault_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_fe_tree_fault |-> upd_disp_result_valid && upd_disp_result.status == StatusMemError &&
      !$past(upd_disp_result_valid && !disp_upd_result_ready));

  // Structural writes of a step, from its command until its result is taken
  logic [UpdateImages-1:0] image_due;
  logic [UpdateImages-1:0] image_written_q;
  logic [UpdateImages-1:0] image_written;
  logic                    root_due;
  logic                    root_written_q;
  logic                    root_written;
  logic                    result_taken;

  always_comb begin
    image_written = image_written_q;
    for (int p = 0; p < UpdateImages; p++) begin
      image_due[p] = mod_write_mask[p] && mod_result.images[p].write;
      if (mod_busy && mod_write_valid && mod_write_ready &&
          mod_write.id == mod_result.images[p].id) begin
        image_written[p] = 1'b1;
      end
    end
    root_due = (mod_root_plan == PlanRootCollapse && mod_result.root_collapse) ||
        (mod_root_plan == PlanRootEmpty && mod_result.root_empty);
    root_written = root_written_q || (mod_result_valid && upd_cache_tree_update_valid &&
        upd_cache_tree_update.set_root);
  end

  assign result_taken = mod_result_valid && mod_result_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_written_q <= '0;
      root_written_q  <= 1'b0;
    end else if (result_taken) begin
      image_written_q <= '0;
      root_written_q  <= 1'b0;
    end else begin
      image_written_q <= image_written;
      root_written_q  <= root_written;
    end
  end

  a_structure_images_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_taken |-> (image_due & ~image_written) == '0);
  a_structure_root_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_taken && root_due |-> root_written);
  a_structure_latches_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_busy |-> !(release_valid && release_slot == token_slot) && !tlatch_release[token_slot]);

  // Slots that wait on a latch wait on a live holder
  logic [NumUpdateSlots-1:0]                 parked_q;
  logic [NumUpdateSlots-1:0][NodeIdWidth-1:0] parked_key_q;
  logic [NumUpdateSlots-1:0]                 holder_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
      parked_key_q <= '0;
    end else begin
      if (handoff_valid) parked_q[handoff_slot] <= 1'b0;
      if (try_valid && !try_granted) begin
        parked_q[try_slot] <= 1'b1;
        parked_key_q[try_slot] <= try_key;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NumUpdateSlots; w++) begin
      holder_live[w] = 1'b0;
      for (int s = 0; s < NumUpdateSlots; s++) begin
        if (leaf_held[s] && !free_slot[s] && leaf_key[s] == parked_key_q[w]) begin
          holder_live[w] = 1'b1;
        end
      end
    end
  end

  a_park_live_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      (parked_q & ~holder_live) == '0);

  // Every latch is released before the slot reports, waits for limbo or is freed
  logic latch_left;

  always_comb begin
    latch_left = 1'b0;
    for (int s = 0; s < NumUpdateSlots; s++) begin
      if ((free_slot[s] || want_limbo[s] || want_result[s]) && (leaf_held[s] || tlatch_held[s])) begin
        latch_left = 1'b1;
      end
    end
  end

  a_latches_released :
  assert property (@(posedge clk) disable iff (!rst_n) !latch_left);

  // Pass one's path serves a slot only if that pass began at the root and read
  // the version that the tree still has, with no change in progress then or
  // now. The slot then keeps its tree latch shared, so no change may begin on
  // the tree until the slot lets the latch go.
  logic [NumUpdateSlots-1:0]                   row_rooted_q;
  logic [NumUpdateSlots-1:0]                   row_busy_q;
  logic [NumUpdateSlots-1:0][VersionWidth-1:0] row_version_q;
  logic [NumUpdateSlots-1:0]                   reused_q;
  logic [NumUpdateSlots-1:0]                   change_met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_rooted_q <= '0;
      row_busy_q <= '1;
      row_version_q <= '0;
      reused_q <= '0;
    end else begin
      for (int s = 0; s < NumUpdateSlots; s++) begin
        if (free_slot[s]) begin
          row_rooted_q[s] <= 1'b0;
          row_busy_q[s] <= 1'b1;
        end else if (pass_row_valid && (pass_row_slot == 3'(s)) && (pass_row_level == '0)) begin
          row_rooted_q[s] <= pass_row.rooted;
          row_busy_q[s] <= pass_row.busy;
          row_version_q[s] <= pass_row.version;
        end
        if (pass_reuse[s]) reused_q[s] <= 1'b1;
        else if (tlatch_release[s] || free_slot[s]) reused_q[s] <= 1'b0;
      end
    end
  end

  // A local change under another level-1 node than a named holder's own may
  // run beside its reused path
  always_comb begin
    for (int s = 0; s < NumUpdateSlots; s++) begin
      change_met[s] = reused_q[s] && upd_cache_tree_update_valid &&
          !(tlatch_held_named[s] && tlatch_held_local[token_slot] &&
            (tlatch_parent[token_slot] != tlatch_parent[s])) &&
          (upd_cache_tree_update.begin_change || upd_cache_tree_update.end_change ||
           upd_cache_tree_update.set_root) && (upd_cache_tree_update.tree == slot_tree[s]);
    end
  end

  for (genvar s = 0; s < NumUpdateSlots; s++) begin : g_pass_reuse
    a_reuse_rooted :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_reuse[s] |-> row_rooted_q[s] && !row_busy_q[s]);
    a_reuse_version :
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_reuse[s] |-> (cache_upd_tree_read.tree.version == row_version_q[s]) &&
        (cache_upd_tree_read.tree.busy == '0));
    a_reuse_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        reused_q[s] |-> !tlatch_structural[s]);
    a_reuse_no_change :
    assert property (@(posedge clk) disable iff (!rst_n) !change_met[s]);
    c_reuse :
    cover property (@(posedge clk) disable iff (!rst_n) pass_reuse[s]);
  end

  // A slot's own path serves its exclusive attempt only where the engine has
  // written none of the nodes above the one it reads first. The model keeps,
  // per slot, the nodes it requested under its last shared grant in request
  // order, and marks each one the engine writes afterwards.
  localparam int unsigned SeenNodes = 16;

  logic [NumUpdateSlots-1:0]                              shared_before_q;
  logic [NumUpdateSlots-1:0][SeenNodes-1:0][NodeIdWidth-1:0] seen_id_q;
  logic [NumUpdateSlots-1:0][SeenNodes-1:0]               seen_written_q;
  logic [NumUpdateSlots-1:0][$clog2(SeenNodes+1)-1:0]     seen_count_q;
  logic [NumUpdateSlots-1:0]                              resume_pending_q;
  logic                                                   write_fire;
  logic                                                   req_fire;
  logic [NumUpdateSlots-1:0]                              own_request;
  logic [NumUpdateSlots-1:0]                              seen_clean;
  logic [NumUpdateSlots-1:0]                              resume_clean;
  logic [NumUpdateSlots-1:0]                              rest_clean;

  assign write_fire = upd_cache_write_valid && cache_upd_write_ready;
  assign req_fire = upd_cache_req_valid && cache_upd_req_ready;

  always_comb begin
    for (int s = 0; s < NumUpdateSlots; s++) begin
      bit found;
      own_request[s] = req_fire &&
          (upd_cache_req.requester == RequesterWidth'(RequesterUpdateBase + s));
      seen_clean[s] = 1'b1;
      resume_clean[s] = 1'b1;
      found = 1'b0;
      for (int i = 0; i < SeenNodes; i++) begin
        if (i < int'(seen_count_q[s])) begin
          if (seen_written_q[s][i]) seen_clean[s] = 1'b0;
          if (!found && seen_id_q[s][i] == upd_cache_req.id) found = 1'b1;
          if (!found && seen_written_q[s][i]) resume_clean[s] = 1'b0;
        end
      end
      if (!found) resume_clean[s] = 1'b0;
    end
  end

  // A resumed descent that goes to its leaf from a recorded child skips that
  // child and every node it requested after it, none of which may have been
  // written since
  always_comb begin
    for (int s = 0; s < NumUpdateSlots; s++) begin
      bit found;
      found = 1'b0;
      rest_clean[s] = 1'b1;
      for (int i = 0; i < SeenNodes; i++) begin
        if (i < int'(seen_count_q[s])) begin
          if (seen_id_q[s][i] == rest_child[s]) found = 1'b1;
          if (found && seen_written_q[s][i]) rest_clean[s] = 1'b0;
        end
      end
      if (!found) rest_clean[s] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_before_q <= '0;
      seen_id_q <= '0;
      seen_written_q <= '0;
      seen_count_q <= '0;
      resume_pending_q <= '0;
    end else begin
      for (int s = 0; s < NumUpdateSlots; s++) begin
        shared_before_q[s] <= tlatch_shared[s];
        if (tlatch_shared[s] && !shared_before_q[s]) begin
          seen_count_q[s] <= '0;
          seen_written_q[s] <= '0;
        end else begin
          for (int i = 0; i < SeenNodes; i++) begin
            if (write_fire && (i < int'(seen_count_q[s])) &&
                (seen_id_q[s][i] == upd_cache_write.id)) begin
              seen_written_q[s][i] <= 1'b1;
            end
          end
          // A write in the cycle of the request counts as after it
          if (own_request[s] && tlatch_shared[s] &&
              (int'(seen_count_q[s]) < SeenNodes)) begin
            seen_id_q[s][seen_count_q[s]] <= upd_cache_req.id;
            seen_written_q[s][seen_count_q[s]] <= write_fire &&
                (upd_cache_write.id == upd_cache_req.id);
            seen_count_q[s] <= seen_count_q[s] + 1'b1;
          end
        end
        if (own_reuse[s] && !own_skip[s]) resume_pending_q[s] <= 1'b1;
        else if (own_request[s]) resume_pending_q[s] <= 1'b0;
      end
    end
  end

  for (genvar s = 0; s < NumUpdateSlots; s++) begin : g_own_path
    a_own_skip_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_skip[s] |-> seen_clean[s] && (seen_count_q[s] != '0));
    a_own_resume_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
        resume_pending_q[s] && own_request[s] |-> resume_clean[s]);
    c_own_skip :
    cover property (@(posedge clk) disable iff (!rst_n) own_skip[s]);
    a_rest_skip_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n) rest_skip[s] |-> rest_clean[s]);
    c_rest_skip :
    cover property (@(posedge clk) disable iff (!rst_n) rest_skip[s]);
  end

  // Slot starts and pass one paths taken, printed at the end of a run
  int unsigned starts_seen = 0;
  int unsigned reuses_seen = 0;

  always @(posedge clk) begin
    if (rst_n && disp_upd_start_valid && upd_disp_start_ready) starts_seen++;
    if (rst_n) reuses_seen += $countones(pass_reuse);
  end

  final begin
    $display("UPDATE first pass paths taken: %0d of %0d slot starts", reuses_seen, starts_seen);
  end

  logic unused_inputs;
  assign unused_inputs = ^{try_granted};

endmodule

bind fx_update fx_update_checker u_fx_update_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .disp_upd_start_valid       (disp_upd_start_valid),
    .upd_disp_start_ready       (upd_disp_start_ready),
    .upd_disp_result_valid      (upd_disp_result_valid),
    .upd_disp_result            (upd_disp_result),
    .disp_upd_result_ready      (disp_upd_result_ready),
    .upd_cache_req_valid        (upd_cache_req_valid),
    .upd_cache_req              (upd_cache_req),
    .cache_upd_req_ready        (cache_upd_req_ready),
    .upd_cache_count_add_valid  (upd_cache_count_add_valid),
    .upd_cache_count_add        (upd_cache_count_add),
    .cache_upd_count_add_ready  (cache_upd_count_add_ready),
    .upd_cache_write_valid      (upd_cache_write_valid),
    .upd_cache_write            (upd_cache_write),
    .cache_upd_write_ready      (cache_upd_write_ready),
    .upd_cache_tree_update_valid(upd_cache_tree_update_valid),
    .upd_cache_tree_update      (upd_cache_tree_update),
    .upd_mem_alloc_valid        (upd_mem_alloc_valid),
    .mem_upd_alloc_ready        (mem_upd_alloc_ready),
    .upd_mem_free_valid         (upd_mem_free_valid),
    .upd_mem_free_id            (upd_mem_free_id),
    .mem_upd_free_ready         (mem_upd_free_ready),
    .upd_mem_reserve_valid      (upd_mem_reserve_valid),
    .upd_mem_reserve_count      (upd_mem_reserve_count),
    .upd_mem_unreserve_valid    (upd_mem_unreserve_valid),
    .upd_mem_unreserve_count    (upd_mem_unreserve_count),
    .upd_fe_tree_fault          (upd_fe_tree_fault),
    .upd_mem_limbo_reserve_valid(upd_mem_limbo_reserve_valid),
    .reserve_slot               (u_ports.reserve_slot_q),
    .limbo_slot                 (u_ports.limbo_slot_q),
    .reserve_asked              (u_ports.reserve_asked),
    .reserve_answered           (u_ports.reserve_answered),
    .limbo_asked                (u_ports.limbo_asked),
    .limbo_answered             (u_ports.limbo_answered),
    .grant_reserve              (grant_reserve),
    .grant_unreserve            (grant_unreserve),
    .grant_limbo                (grant_limbo),
    .grant_limbo_return         (grant_limbo_return),
    .try_granted                (try_granted),
    .leaf_held                  (held),
    .leaf_key                   (leaf_key),
    .release_valid              (release_valid),
    .release_slot               (release_slot),
    .try_valid                  (try_valid),
    .try_slot                   (try_slot),
    .count_valid_q              (u_ports.count_valid_q),
    .count_slot_q               (u_ports.count_slot_q),
    .count_busy                 (count_busy),
    .count_left                 (count_left),
    .cache_upd_count_add_done   (cache_upd_count_add_done),
    .count_held_q               (u_ports.count_held_q),
    .req_valid_q                (u_ports.req_valid_q),
    .tlatch_held                (tlatch_held),
    .tlatch_held_exclusive      (tlatch_held_exclusive),
    .tlatch_held_local          (tlatch_held_local),
    .tlatch_held_named          (tlatch_held_named),
    .tlatch_tree                (tlatch_tree),
    .tlatch_parent              (tlatch_held_parent),
    .tlatch_release             (tlatch_release),
    .slot_tree                  (tree),
    .leaf_write                 (u_edit.leaf_port),
    .leaf_write_slot            (u_edit.leaf_slot_q),
    .free_slot                  (free_slot),
    .want_limbo                 (want_limbo),
    .want_result                (want_result),
    .grant_result               (grant_result),
    .restarts                   (restarts),
    .result_load                (u_ports.result_load),
    .handoff_valid              (handoff_valid),
    .handoff_slot               (handoff_slot),
    .try_key                    (try_key),
    .mod_busy                   (mod_busy),
    .token_slot                 (u_modify.slot_q),
    .mod_write_valid            (mod_write_valid),
    .mod_write                  (mod_write),
    .mod_write_ready            (mod_write_ready),
    .mod_result_valid           (mod_result_valid),
    .mod_result                 (mod_result),
    .mod_result_ready           (mod_result_ready),
    .mod_write_mask             (u_modify.plan_write_mask_q),
    .mod_root_plan              (u_modify.plan_root_q),
    .pass_reuse                 (pass_reuse),
    .cache_upd_tree_read        (cache_upd_tree_read),
    .pass_row_valid             (u_pass_load.read_valid_q),
    .pass_row_slot              (u_pass_load.read_slot_q),
    .pass_row_level             (u_pass_load.pass_slot_write_level),
    .pass_row                   (search_upd_pass_level),
    .own_reuse                  ({
        g_slot[7].u_slot.own_reuse,
        g_slot[6].u_slot.own_reuse,
        g_slot[5].u_slot.own_reuse,
        g_slot[4].u_slot.own_reuse,
        g_slot[3].u_slot.own_reuse,
        g_slot[2].u_slot.own_reuse,
        g_slot[1].u_slot.own_reuse,
        g_slot[0].u_slot.own_reuse
    }),
    .own_skip                   ({
        g_slot[7].u_slot.own_skip,
        g_slot[6].u_slot.own_skip,
        g_slot[5].u_slot.own_skip,
        g_slot[4].u_slot.own_skip,
        g_slot[3].u_slot.own_skip,
        g_slot[2].u_slot.own_skip,
        g_slot[1].u_slot.own_skip,
        g_slot[0].u_slot.own_skip
    }),
    .rest_skip                  ({
        g_slot[7].u_slot.rest_skip,
        g_slot[6].u_slot.rest_skip,
        g_slot[5].u_slot.rest_skip,
        g_slot[4].u_slot.rest_skip,
        g_slot[3].u_slot.rest_skip,
        g_slot[2].u_slot.rest_skip,
        g_slot[1].u_slot.rest_skip,
        g_slot[0].u_slot.rest_skip
    }),
    .rest_child                 ({
        g_slot[7].u_slot.visit_slot_child_s1,
        g_slot[6].u_slot.visit_slot_child_s1,
        g_slot[5].u_slot.visit_slot_child_s1,
        g_slot[4].u_slot.visit_slot_child_s1,
        g_slot[3].u_slot.visit_slot_child_s1,
        g_slot[2].u_slot.visit_slot_child_s1,
        g_slot[1].u_slot.visit_slot_child_s1,
        g_slot[0].u_slot.visit_slot_child_s1
    })
);
