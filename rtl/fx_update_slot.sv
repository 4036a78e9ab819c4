// One update slot. It holds an op from its start to its result. The slot first
// asks for its tree's latch in shared mode, descends without node latches,
// latches the leaf and hands the leaf read to the edit unit. A leaf that the
// edit would overflow or drain sends the op back, holding nothing, to ask for
// the tree latch in exclusive mode, where it reserves its exact need and runs
// the structural engine. A split whose parent has room and is not the root
// asks for the local mode on that parent instead, and falls back to the
// exclusive mode if its path shows another parent or a full one. A first
// shared request names pass one's level-1 node, so it can be granted beside
// local holders under other parents, and its descent lets go when it reaches
// another level-1 node. Count-adds from the saved path are issued at the end,
// and the tree latch is released only once every one has been applied.
module fx_update_slot
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start
    input logic          disp_slot_start,
    input fx_upd_start_t disp_upd_start,

    // Port grants
    input logic ports_slot_grant_try,
    input logic ports_slot_grant_tree,
    input logic ports_slot_grant_read,
    input logic ports_slot_grant_reserve,
    input logic ports_slot_grant_unreserve,
    input logic ports_slot_grant_limbo,
    input logic ports_slot_grant_limbo_return,
    input logic ports_slot_grant_count,
    input logic ports_slot_grant_plain,
    input logic ports_slot_grant_token,
    input logic ports_slot_grant_result,
    input logic ports_slot_count_busy,
    input logic ports_slot_tree_data,

    // Port wants
    output logic slot_ports_want_try,
    output logic slot_ports_want_tree,
    output logic slot_ports_want_read,
    output logic slot_ports_want_reserve,
    output logic slot_ports_want_unreserve,
    output logic slot_ports_want_limbo,
    output logic slot_ports_want_limbo_return,
    output logic slot_ports_want_count,
    output logic slot_ports_want_plain,
    output logic slot_ports_want_token,
    output logic slot_ports_want_result,
    output logic [LevelWidth-1:0] slot_ports_count_pick,

    // Tree latch
    input  logic tlatch_slot_grant,
    input  logic tlatch_slot_held,
    output logic slot_tlatch_request_valid,
    output logic slot_tlatch_request_exclusive,
    output logic slot_tlatch_request_local,
    output logic slot_tlatch_request_named,
    output logic [NodeIdWidth-1:0] slot_tlatch_request_parent,
    output logic slot_tlatch_release,
    output logic slot_tlatch_reask,

    // Leaf latch
    input logic latch_slot_try_granted,
    input logic latch_slot_handoff,
    input logic latch_slot_held,

    // Tree table, node visits and wakes
    input logic         [   HeightWidth-1:0] cache_slot_tree_height,
    input logic         [   NodeIdWidth-1:0] cache_slot_tree_root,
    input logic         [  VersionWidth-1:0] cache_slot_tree_version,
    input logic                              cache_slot_tree_busy,
    input logic                              visit_slot_valid_s1,
    input fx_node_rsp_e                      visit_slot_outcome_s1,
    input logic                              visit_slot_ok_s1,
    input logic         [     FillWidth-1:0] visit_slot_fill_s1,
    input logic         [ EntryIdxWidth-1:0] visit_slot_index_s1,
    input logic         [   NodeIdWidth-1:0] visit_slot_child_s1,
    input logic         [   NodeIdWidth-1:0] visit_slot_sibling_s1,
    input logic                              visit_slot_has_left_s1,
    input logic                              cache_slot_wake,
    input logic                              cache_slot_wake_error,

    // First pass path
    input  logic                     pass_slot_loading,
    input  logic                     pass_slot_usable,
    input  logic                     pass_slot_rooted,
    input  logic [ VersionWidth-1:0] pass_slot_version,
    input  logic [   LevelWidth-1:0] pass_slot_top,
    input  logic                     pass_slot_write,
    input  logic [   LevelWidth-1:0] pass_slot_write_level,
    input  logic [  NodeIdWidth-1:0] pass_slot_write_id,
    input  logic [EntryIdxWidth-1:0] pass_slot_write_index,
    output logic                     slot_pass_take,
    output logic                     slot_pass_reuse,

    // Leaf edits and the structural engine
    input  logic                 edit_slot_accepted,
    input  logic                 edit_slot_presence_bad,
    input  logic                 edit_slot_done,
    input  logic                 mod_slot_cmd_valid,
    input  logic                 mod_slot_done,
    input  logic                 mod_slot_done_cascade,
    input  logic                 mod_slot_done_fault,
    input  logic [MaxHeight-1:0] mod_slot_done_count,
    input  logic                 mod_slot_count_early,
    input  logic [MaxHeight-1:0] mod_slot_count_early_mask,
    input  logic                 mod_slot_alloc,
    input  logic                 mod_slot_free,
    input  logic                 mod_slot_read_error,
    input  logic                   edit_slot_write_seen,
    input  logic [NodeIdWidth-1:0] edit_slot_write_id,
    output logic                 slot_edit_wait,
    output logic                 slot_edit_reread,
    output logic                 slot_edit_remove,
    output logic                 slot_edit_leaf_only,

    // Reservations
    input logic mem_upd_reserve_ok,
    input logic ports_slot_pool_quiet,
    input logic mem_upd_limbo_reserve_ok,

    // Slot fields
    output logic                                          slot_top_free,
    output logic                                          slot_top_pass,
    output logic                                          slot_top_wake_error,
    output logic                                          slot_top_exclusive,
    output logic [     CtxIdWidth-1:0]                    slot_ctx,
    output logic [UpdateKindWidth-1:0]                    slot_kind,
    output logic [    TreeIdWidth-1:0]                    slot_tree,
    output logic [       KeyWidth-1:0]                    slot_key,
    output logic [     ValueWidth-1:0]                    slot_value,
    output logic [     ValueWidth-1:0]                    slot_old_value,
    output logic                                          slot_no_space,
    output logic [    HeightWidth-1:0]                    slot_height,
    output logic [     LevelWidth-1:0]                    slot_level,
    output logic [     LevelWidth-1:0]                    slot_work_level,
    output logic [    NodeIdWidth-1:0]                    slot_next_id,
    output logic [    HeightWidth-1:0]                    slot_goal,
    output logic [    HeightWidth-1:0]                    slot_target,
    output logic [    HeightWidth-1:0]                    slot_node_held,
    output logic [    HeightWidth-1:0]                    slot_limbo_held,
    output logic                                          slot_unreserve_part,
    output logic [      MaxHeight-1:0][  NodeIdWidth-1:0] slot_path_id,
    output logic [      MaxHeight-1:0][EntryIdxWidth-1:0] slot_path_index,
    output logic [      MaxHeight-1:0][    FillWidth-1:0] slot_path_fill,
    output logic [    NodeIdWidth-1:0]                    slot_sibling_id,
    output logic                                          slot_sibling_left,
    output logic [      MaxHeight-1:0]                    slot_count_left,

    // Failed node checks of the pass
    output logic [RestartCountWidth-1:0] slot_restarts
);

  // Slot registers
  fx_update_slot_state_e                       state_q;
  fx_update_slot_state_e                       after_q;
  logic                  [     CtxIdWidth-1:0] ctx_q;
  logic                  [UpdateKindWidth-1:0] kind_q;
  logic                  [    TreeIdWidth-1:0] tree_q;
  logic                  [       KeyWidth-1:0] key_q;
  logic                  [     ValueWidth-1:0] value_q;
  logic                  [     ValueWidth-1:0] old_value_q;
  logic                  [    HeightWidth-1:0] height_q;
  logic                  [     LevelWidth-1:0] level_q;
  logic                  [     LevelWidth-1:0] work_level_q;
  logic                  [    NodeIdWidth-1:0] next_id_q;
  logic                  [    HeightWidth-1:0] limbo_target_q;
  logic                  [    HeightWidth-1:0] node_held_q;
  logic                  [    HeightWidth-1:0] limbo_held_q;
  logic                                        no_space_q;
  logic                                        exclusive_q;
  logic                                        local_q;
  logic                                        named_q;
  logic                                        name_spent_q;
  logic                                        plain_q;
  logic                  [      MaxHeight-1:0] count_q;
  logic                                        pass_q;
  logic                                        edit_finished_q;
  logic                  [RestartCountWidth-1:0] restarts_q;

  // The slot's own path, the change flag of its tree read and the levels
  // that the engine has written since
  logic                                        path_valid_q;
  logic                                        path_busy_q;
  logic                  [      MaxHeight-1:0] path_moved_q;
  logic                                        own_resume_q;

  // Decisions
  logic                  [    HeightWidth-1:0] need;
  logic                                        path_record;
  logic                  [    HeightWidth-1:0] goal;
  logic                                        leaf_only;
  logic                                        visit_leaf_only;
  logic                                        edit_wait;
  logic                                        wake_error;
  logic                                        release_done;
  logic                                        path_reuse;
  logic                                        pass_reuse;
  logic                                        limit_next;
  logic                  [      MaxHeight-1:0] ancestors;
  logic                  [      MaxHeight-1:0] path_hit;
  logic                  [    NodeIdWidth-1:0] path_root;
  logic                  [     LevelWidth-1:0] resume_level;
  logic                                        limbo_short;
  logic                                        own_reuse;
  logic                                        own_skip;
  logic                  [    NodeIdWidth-1:0] resume_id;
  logic                  [      MaxHeight-1:0] below_level;
  logic                                        rest_skip;
  logic                                        local_fit;
  logic                                        local_stray;
  logic                                        local_full;
  logic                                        name_fit;
  logic                                        named_low;

  // Path record and decisions. A shared attempt that finds its leaf unsafe
  // records the leaf too, for the exclusive attempt that follows.
  assign path_record = visit_slot_valid_s1 && (visit_slot_outcome_s1 == RspHit) &&
      visit_slot_ok_s1 && ((state_q == SlotReadWait) ||
      ((state_q == SlotEditWait) && !exclusive_q && !edit_slot_accepted &&
      !edit_slot_presence_bad && !visit_leaf_only));

  fx_update_slot_path u_path (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slot_path_kind        (kind_q),
      .slot_path_height      (height_q),
      .slot_path_level       (level_q),
      .slot_path_work_level  (work_level_q),
      .slot_path_next_id     (next_id_q),
      .slot_path_record      (path_record),
      .visit_path_fill_s1    (visit_slot_fill_s1),
      .visit_path_index_s1   (visit_slot_index_s1),
      .visit_path_sibling_s1 (visit_slot_sibling_s1),
      .visit_path_has_left_s1(visit_slot_has_left_s1),
      .pass_path_write       (pass_slot_write),
      .pass_path_write_level (pass_slot_write_level),
      .pass_path_write_id    (pass_slot_write_id),
      .pass_path_write_index (pass_slot_write_index),
      .path_slot_id          (slot_path_id),
      .path_slot_index       (slot_path_index),
      .path_slot_fill        (slot_path_fill),
      .path_slot_need        (need),
      .path_slot_sibling_id  (slot_sibling_id),
      .path_slot_sibling_left(slot_sibling_left),
      .path_slot_leaf_only   (leaf_only)
  );

  fx_update_slot_decide u_decide (
      .slot_decide_state             (state_q),
      .slot_decide_kind              (kind_q),
      .slot_decide_height            (height_q),
      .slot_decide_node_held         (node_held_q),
      .slot_decide_limbo_held        (limbo_held_q),
      .slot_decide_limbo_target      (limbo_target_q),
      .slot_decide_plain             (plain_q),
      .slot_decide_count             (count_q),
      .path_decide_need              (need),
      .visit_decide_fill_s1          (visit_slot_fill_s1),
      .mod_decide_cmd_valid          (mod_slot_cmd_valid),
      .pass_decide_loading           (pass_slot_loading),
      .decide_slot_goal              (goal),
      .decide_slot_visit_leaf_only   (visit_leaf_only),
      .decide_slot_edit_wait         (edit_wait),
      .decide_ports_want_try         (slot_ports_want_try),
      .decide_ports_want_tree        (slot_ports_want_tree),
      .decide_ports_want_read        (slot_ports_want_read),
      .decide_ports_want_reserve     (slot_ports_want_reserve),
      .decide_ports_want_unreserve   (slot_ports_want_unreserve),
      .decide_ports_want_limbo       (slot_ports_want_limbo),
      .decide_ports_want_limbo_return(slot_ports_want_limbo_return),
      .decide_ports_want_count       (slot_ports_want_count),
      .decide_ports_want_plain       (slot_ports_want_plain),
      .decide_ports_want_token       (slot_ports_want_token),
      .decide_ports_want_result      (slot_ports_want_result),
      .decide_ports_count_pick       (slot_ports_count_pick)
  );

  // Wakes of slots parked on a cache miss
  assign wake_error = cache_slot_wake && cache_slot_wake_error &&
      ((state_q == SlotMissWait) || (state_q == SlotEditMiss));

  // Every exit from a latched phase goes through the release state, which
  // drops the tree latch in its last cycle
  assign release_done = (state_q == SlotRelease) && !plain_q && (count_q == '0) &&
      !ports_slot_count_busy;

  // Path watch: an engine write of a node on the slot's own path marks that
  // level. Leaf edits write only leaves, so the levels above see only
  // structural writes. The leaf's id is the one in next_id_q.
  always_comb begin
    path_hit = '0;
    path_hit[0] = (next_id_q == edit_slot_write_id);
    for (int l = 1; l < MaxHeight; l++) begin
      path_hit[l] = (HeightWidth'(l) < height_q) && (slot_path_id[l] == edit_slot_write_id);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_moved_q <= '0;
    end else begin
      if ((state_q == SlotTreeWait) && ports_slot_tree_data && !exclusive_q) begin
        path_moved_q <= '0;
      end else if (edit_slot_write_seen) begin
        path_moved_q <= path_moved_q | path_hit;
      end
    end
  end

  // Every level above the highest written one still leads to the same node,
  // so the descent resumes there. With nothing written the recorded leaf
  // visit still holds.
  always_comb begin
    resume_level = '0;
    for (int l = 0; l < MaxHeight; l++) begin
      if (path_moved_q[l]) resume_level = LevelWidth'(l);
    end
    resume_id = (resume_level == '0) ? next_id_q : slot_path_id[resume_level];
  end

  assign path_root = (height_q > HeightWidth'(1)) ?
      slot_path_id[LevelWidth'(height_q - HeightWidth'(1))] : next_id_q;

  // The slot's own path serves an exclusive attempt if the root and height
  // are those of its descent and no change is in progress. Under the local
  // latch a change in progress belongs to a split under another parent, which
  // writes no node of this path, so only the descent's own tree read counts.
  assign path_reuse = path_valid_q && (!cache_slot_tree_busy || local_q) && !path_busy_q &&
      (cache_slot_tree_height == height_q) && (cache_slot_tree_root == path_root);

  // An exclusive delete on a tree that grew since its limbo reservation
  assign limbo_short = exclusive_q && (kind_q == UpdateDelete) &&
      (cache_slot_tree_height + HeightWidth'(LimboSpare) > limbo_held_q);

  assign own_reuse = (state_q == SlotTreeWait) && ports_slot_tree_data && exclusive_q &&
      !limbo_short && (cache_slot_tree_height != '0) && path_reuse;
  assign own_skip = own_reuse && (path_moved_q == '0);

  // A resumed descent that meets its recorded child again, with nothing below
  // it written, still has the visits it recorded there and goes to the leaf
  always_comb begin
    for (int l = 0; l < MaxHeight; l++) begin
      below_level[l] = (LevelWidth'(l) < level_q);
    end
  end

  assign rest_skip = (state_q == SlotReadWait) && visit_slot_valid_s1 &&
      (visit_slot_outcome_s1 == RspHit) && visit_slot_ok_s1 && own_resume_q && (level_q != '0) &&
      (visit_slot_child_s1 == slot_path_id[level_q-LevelWidth'(1)]) &&
      ((path_moved_q & below_level) == '0);

  // Pass one's own path serves a leaf edit if it began at the root and no
  // structural change began since pass one read the tree table
  assign pass_reuse = pass_slot_usable && (cache_slot_tree_version == pass_slot_version) &&
      !cache_slot_tree_busy &&
      (cache_slot_tree_height == HeightWidth'(pass_slot_top) + HeightWidth'(1));

  assign limit_next = (restarts_q == RestartCountWidth'(RestartLimit - 1));

  // Local mode: an insert that found a full leaf under a level-1 parent that
  // is not the root, and that has room by the slot's own descent. Pass one's
  // path gives the parent but not its fill, which the local attempt reads.
  assign local_fit = (kind_q == UpdateInsert) && (height_q > HeightWidth'(2)) &&
      (!path_valid_q || (slot_path_fill[1] < FillWidth'(NodeEntries)));

  // A local descent that reaches another parent, or a parent that filled up,
  // lets go and asks for the exclusive mode. A named shared descent that
  // reaches another level-1 node lets go and asks again without a name.
  assign local_stray = (local_q || named_q) && (level_q == LevelWidth'(2)) &&
      (visit_slot_child_s1 != slot_path_id[1]);
  assign local_full = local_q && (level_q == LevelWidth'(1)) &&
      (visit_slot_fill_s1 >= FillWidth'(NodeEntries));

  // Named shared request: pass one's level-1 node, once the load is over, even
  // from a pass that saw a change in progress, because the descent checks it
  assign name_fit = !exclusive_q && !local_q && !name_spent_q && pass_slot_rooted &&
      (pass_slot_top >= LevelWidth'(2));

  // A named holder on a tree of height 2 or less has no level-1 node below
  // the root, so it lets go and asks again without a name
  assign named_low = named_q && (cache_slot_tree_height < HeightWidth'(3));

  // Ancestors of the leaf, one count-add each
  always_comb begin
    for (int l = 0; l < MaxHeight; l++) begin
      ancestors[l] = (l != 0) && (HeightWidth'(l) < height_q);
    end
  end

  // Slot control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SlotFree;
      after_q <= SlotFree;
      ctx_q <= '0;
      kind_q <= '0;
      tree_q <= '0;
      key_q <= '0;
      value_q <= '0;
      old_value_q <= '0;
      height_q <= '0;
      level_q <= '0;
      work_level_q <= '0;
      next_id_q <= '0;
      limbo_target_q <= '0;
      node_held_q <= '0;
      limbo_held_q <= '0;
      no_space_q <= '0;
      exclusive_q <= '0;
      local_q <= '0;
      named_q <= '0;
      name_spent_q <= '0;
      restarts_q <= '0;
      plain_q <= '0;
      count_q <= '0;
      pass_q <= '0;
      path_valid_q <= '0;
      path_busy_q <= '0;
      own_resume_q <= '0;
    end else begin
      unique case (state_q)
        SlotFree: begin
          if (disp_slot_start) begin
            ctx_q <= disp_upd_start.op.ctx;
            tree_q <= disp_upd_start.op.tree_a;
            key_q <= disp_upd_start.op.key;
            value_q <= disp_upd_start.op.value;
            old_value_q <= disp_upd_start.old_value;
            if (disp_upd_start.op.opcode == OpDelete) kind_q <= UpdateDelete;
            else if (disp_upd_start.found) kind_q <= UpdateOverwrite;
            else kind_q <= UpdateInsert;
            height_q <= '0;
            node_held_q <= '0;
            limbo_held_q <= '0;
            limbo_target_q <= '0;
            no_space_q <= 1'b0;
            exclusive_q <= 1'b0;
            local_q <= 1'b0;
            named_q <= 1'b0;
            name_spent_q <= 1'b0;
            restarts_q <= '0;
            path_valid_q <= 1'b0;
            state_q <= SlotLatchAsk;
          end
        end

        SlotLatchAsk: begin
          if (tlatch_slot_grant) begin
            named_q <= name_fit;
            state_q <= SlotTreeRead;
          end
        end

        SlotTreeRead: begin
          if (ports_slot_grant_tree) begin
            pass_q  <= 1'b1;
            state_q <= SlotTreeWait;
          end
        end

        SlotTreeWait: begin
          if (ports_slot_tree_data) begin
            name_spent_q <= 1'b1;
            height_q <= cache_slot_tree_height;
            level_q <= LevelWidth'(cache_slot_tree_height - HeightWidth'(1));
            next_id_q <= cache_slot_tree_root;
            // A change in progress beside a named holder is a local one under
            // another level-1 node, which writes no node of the path
            path_busy_q <= cache_slot_tree_busy && !named_q;
            own_resume_q <= own_reuse && !own_skip;
            if (limbo_short) begin
              // The tree grew since the limbo reservation, so we let go and reserve more
              limbo_target_q <= cache_slot_tree_height + HeightWidth'(LimboSpare);
              plain_q <= 1'b0;
              count_q <= '0;
              after_q <= SlotLimbo;
              state_q <= SlotRelease;
            end else if (named_low ||
                         (local_q && !own_reuse && (cache_slot_tree_height <= HeightWidth'(2)))) begin
              // The parent would be the root now
              local_q <= 1'b0;
              plain_q <= 1'b0;
              count_q <= '0;
              after_q <= SlotLatchAsk;
              state_q <= SlotRelease;
            end else if (cache_slot_tree_height == '0) begin
              level_q <= '0;
              if (exclusive_q) begin
                state_q <= SlotLeaf;
              end else begin
                exclusive_q <= 1'b1;
                plain_q <= 1'b0;
                count_q <= '0;
                after_q <= SlotLatchAsk;
                state_q <= SlotRelease;
              end
            end else if (own_reuse) begin
              level_q   <= resume_level;
              next_id_q <= resume_id;
              state_q   <= own_skip ? SlotLeaf : SlotRead;
            end else if (cache_slot_tree_height == HeightWidth'(1) && !exclusive_q) begin
              path_valid_q <= 1'b1;
              state_q <= SlotLeafTry;
            end else if (!exclusive_q && pass_reuse) begin
              // Pass one records no siblings or fills, so a structural change descends again
              level_q <= '0;
              next_id_q <= slot_path_id[0];
              path_valid_q <= 1'b0;
              state_q <= SlotLeafTry;
            end else begin
              path_valid_q <= 1'b0;
              state_q <= SlotRead;
            end
          end
        end

        SlotRead: begin
          if (ports_slot_grant_read) state_q <= SlotReadWait;
        end

        SlotReadWait: begin
          if (visit_slot_valid_s1) begin
            unique case (visit_slot_outcome_s1)
              RspHit: begin
                if (!visit_slot_ok_s1) begin
                  // The failure that reaches the restart limit gives up with MEM_ERROR
                  restarts_q <= restarts_q + RestartCountWidth'(1);
                  local_q <= 1'b0;
                  plain_q <= 1'b0;
                  count_q <= '0;
                  after_q <= limit_next ? SlotUnreserve : SlotLatchAsk;
                  state_q <= SlotRelease;
                end else if (level_q == '0) begin
                  state_q <= SlotLeaf;
                end else if (local_stray || local_full) begin
                  local_q <= 1'b0;
                  plain_q <= 1'b0;
                  count_q <= '0;
                  after_q <= SlotLatchAsk;
                  state_q <= SlotRelease;
                end else begin
                  next_id_q <= visit_slot_child_s1;
                  level_q <= level_q - LevelWidth'(1);
                  if (level_q == LevelWidth'(1) && !exclusive_q) begin
                    path_valid_q <= 1'b1;
                    state_q <= SlotLeafTry;
                  end else if (rest_skip) begin
                    level_q   <= '0;
                    next_id_q <= slot_path_id[0];
                    state_q   <= SlotLeaf;
                  end else begin
                    state_q <= SlotRead;
                  end
                end
              end
              RspParked: state_q <= SlotMissWait;
              default:   state_q <= SlotRead;
            endcase
          end
        end

        SlotMissWait: begin
          if (wake_error) begin
            state_q <= SlotHalt;
          end else if (cache_slot_wake) begin
            state_q <= SlotRead;
          end
        end

        SlotLeafTry: begin
          if (ports_slot_grant_try) begin
            state_q <= latch_slot_try_granted ? SlotEditRead : SlotLeafWait;
          end
        end

        SlotLeafWait: begin
          if (latch_slot_handoff) state_q <= SlotEditRead;
        end

        SlotLeaf: begin
          if (goal == node_held_q || ports_slot_grant_unreserve ||
              (ports_slot_grant_reserve && mem_upd_reserve_ok)) begin
            node_held_q <= goal;
            work_level_q <= '0;
            next_id_q <= slot_path_id[0];
            if (leaf_only) state_q <= SlotEditRead;
            else state_q <= SlotModifyWait;
          end else if (ports_slot_grant_reserve) begin
            // NO_SPACE only with the pool quiet, otherwise wait for it holding nothing
            no_space_q <= ports_slot_pool_quiet;
            plain_q <= 1'b0;
            count_q <= '0;
            after_q <= ports_slot_pool_quiet ? SlotUnreserve : SlotQuiet;
            state_q <= SlotRelease;
          end
        end

        SlotQuiet: begin
          if (ports_slot_grant_unreserve) node_held_q <= '0;
          if (node_held_q == '0 && ports_slot_pool_quiet) state_q <= SlotLatchAsk;
        end

        SlotLimbo: begin
          if (limbo_target_q <= limbo_held_q) begin
            state_q <= SlotLatchAsk;
          end else if (ports_slot_grant_limbo && mem_upd_limbo_reserve_ok) begin
            limbo_held_q <= limbo_target_q;
            state_q <= SlotLatchAsk;
          end
        end

        SlotModifyWait: begin
          if (ports_slot_grant_token) state_q <= SlotModify;
        end

        SlotModify: begin
          if (mod_slot_count_early) count_q <= mod_slot_count_early_mask;
          if (ports_slot_grant_count) count_q[slot_ports_count_pick] <= 1'b0;
          if (mod_slot_done) begin
            if (mod_slot_done_fault) begin
              restarts_q <= restarts_q + RestartCountWidth'(1);
              local_q <= 1'b0;
              plain_q <= 1'b0;
              count_q <= '0;
              after_q <= limit_next ? SlotUnreserve : SlotLatchAsk;
              state_q <= SlotRelease;
            end else if (mod_slot_done_cascade) begin
              work_level_q <= work_level_q + LevelWidth'(1);
              state_q <= SlotModifyWait;
            end else begin
              // An insert took its count-adds at its last level's first write
              plain_q <= 1'b0;
              if (kind_q != UpdateInsert) count_q <= mod_slot_done_count;
              after_q <= SlotUnreserve;
              state_q <= SlotRelease;
            end
          end
          if (mod_slot_alloc) begin
            node_held_q <= node_held_q - HeightWidth'(1);
          end
          if (mod_slot_free) begin
            limbo_held_q <= limbo_held_q - HeightWidth'(1);
          end
          if (mod_slot_read_error) state_q <= SlotHalt;
        end

        SlotEditRead: begin
          if (ports_slot_grant_read) state_q <= SlotEditWait;
        end

        SlotEditWait: begin
          if (visit_slot_valid_s1) begin
            unique case (visit_slot_outcome_s1)
              RspHit: begin
                if (edit_slot_accepted) begin
                  state_q <= SlotEditRun;
                end else if (!visit_slot_ok_s1 || edit_slot_presence_bad ||
                             (exclusive_q && !visit_leaf_only)) begin
                  restarts_q <= restarts_q + RestartCountWidth'(1);
                  local_q <= 1'b0;
                  plain_q <= latch_slot_held;
                  count_q <= '0;
                  after_q <= limit_next ? SlotUnreserve : SlotLatchAsk;
                  state_q <= SlotRelease;
                end else if (!visit_leaf_only) begin
                  // Another edit filled or drained the leaf since pass one
                  exclusive_q <= 1'b1;
                  local_q <= local_fit;
                  plain_q <= latch_slot_held;
                  count_q <= '0;
                  limbo_target_q <= height_q + HeightWidth'(LimboSpare);
                  after_q <= (kind_q == UpdateDelete) ? SlotLimbo : SlotLatchAsk;
                  state_q <= SlotRelease;
                end else begin
                  state_q <= SlotEditRead;
                end
              end
              RspParked: state_q <= SlotEditMiss;
              default:   state_q <= SlotEditRead;
            endcase
          end
        end

        SlotEditMiss: begin
          if (wake_error) begin
            state_q <= SlotHalt;
          end else if (cache_slot_wake) begin
            state_q <= SlotEditRead;
          end
        end

        SlotEditRun: begin
          if (edit_finished_q || edit_slot_done) begin
            plain_q <= latch_slot_held;
            count_q <= (kind_q == UpdateOverwrite) ? '0 : ancestors;
            after_q <= SlotUnreserve;
            state_q <= SlotRelease;
          end
        end

        SlotRelease: begin
          if (ports_slot_grant_count) count_q[slot_ports_count_pick] <= 1'b0;
          if (ports_slot_grant_plain) plain_q <= 1'b0;
          if (release_done) begin
            pass_q  <= 1'b0;
            state_q <= after_q;
          end
        end

        SlotUnreserve: begin
          if (ports_slot_grant_unreserve) node_held_q <= '0;
          if (ports_slot_grant_limbo_return) limbo_held_q <= '0;
          if ((node_held_q == '0 || ports_slot_grant_unreserve) &&
              (limbo_held_q == '0 || ports_slot_grant_limbo_return)) begin
            state_q <= SlotResult;
          end
        end

        SlotResult: begin
          if (ports_slot_grant_result) state_q <= SlotFree;
        end

        default: begin
          state_q <= SlotHalt;
        end
      endcase
    end
  end

  // Edits whose leaf write is accepted in the cycle the edit is
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_finished_q <= '0;
    end else begin
      if (state_q == SlotEditRun) begin
        edit_finished_q <= 1'b0;
      end else if (edit_slot_done) begin
        edit_finished_q <= 1'b1;
      end
    end
  end

  // First pass path, offered at the first tree read only
  assign slot_pass_take = (state_q == SlotTreeWait) && ports_slot_tree_data;
  assign slot_pass_reuse = slot_pass_take && !exclusive_q && pass_reuse &&
      (cache_slot_tree_height > HeightWidth'(1));

  // Tree latch
  // A first request waits for pass one's path, so that it carries the name. An
  // unnamed shared holder would keep every local change of the tree out.
  assign slot_tlatch_request_valid = (state_q == SlotLatchAsk) && !(pass_slot_loading && !name_spent_q);
  assign slot_tlatch_request_exclusive = exclusive_q && !local_q;
  assign slot_tlatch_request_local = local_q;
  assign slot_tlatch_request_named = name_fit;
  assign slot_tlatch_request_parent = slot_path_id[1];
  assign slot_tlatch_release = release_done && tlatch_slot_held;
  assign slot_tlatch_reask = (after_q == SlotLatchAsk);

  // Slot fields
  assign slot_top_free = (state_q == SlotFree);
  assign slot_top_pass = pass_q;
  assign slot_top_wake_error = wake_error;
  // Local and exclusive holders alike
  assign slot_top_exclusive = exclusive_q && tlatch_slot_held;
  assign slot_ctx = ctx_q;
  assign slot_kind = kind_q;
  assign slot_tree = tree_q;
  assign slot_key = key_q;
  assign slot_value = value_q;
  assign slot_old_value = old_value_q;
  assign slot_no_space = no_space_q;
  assign slot_restarts = restarts_q;
  assign slot_height = height_q;
  assign slot_level = level_q;
  assign slot_work_level = work_level_q;
  assign slot_next_id = next_id_q;
  assign slot_goal = goal;
  assign slot_target = limbo_target_q;
  assign slot_node_held = node_held_q;
  assign slot_limbo_held = limbo_held_q;
  assign slot_unreserve_part = (state_q == SlotLeaf);
  assign slot_count_left = count_q;
  assign slot_edit_wait = edit_wait;
  assign slot_edit_reread = (state_q == SlotEditWait);
  assign slot_edit_remove = (kind_q == UpdateDelete);
  assign slot_edit_leaf_only = visit_leaf_only;

endmodule
