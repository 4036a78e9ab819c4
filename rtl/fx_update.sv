// Update engine for INSERT and DELETE after their first pass. Each op takes
// one of eight slots and makes a latched descent from its tree's anchor,
// releasing ancestors with count-adds wherever a node is safe and the node
// reservation covers the worst case below. Descents of all slots interleave
// on shared ports. Edits inside one leaf overlap in fx_update_edit, and
// structural changes run one slot at a time in fx_update_modify.
module fx_update
  import fx_pkg::*;
  import fx_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          disp_upd_start_valid,
    input  fx_upd_start_t disp_upd_start,
    output logic          upd_disp_start_ready,
    output logic          upd_disp_result_valid,
    output fx_result_t    upd_disp_result,
    input  logic          disp_upd_result_ready,

    output logic                              upd_cache_tree_read_valid,
    output logic            [TreeIdWidth-1:0] upd_cache_tree_read_tree,
    input  fx_tree_read_t                     cache_upd_tree_read,
    output logic                              upd_cache_tree_update_valid,
    output fx_tree_update_t                   upd_cache_tree_update,

    output logic         upd_cache_req_valid,
    output fx_node_req_t upd_cache_req,
    input  logic         cache_upd_req_ready,
    input  logic         cache_upd_rsp_valid,
    input  fx_node_rsp_t cache_upd_rsp,
    input  logic         cache_wake_valid,
    input  fx_wake_t     cache_wake,

    output logic           upd_cache_count_add_valid,
    output fx_count_add_t  upd_cache_count_add,
    input  logic           cache_upd_count_add_ready,
    output logic           upd_cache_write_valid,
    output fx_node_write_t upd_cache_write,
    input  logic           cache_upd_write_ready,

    output logic                   upd_mem_reserve_valid,
    output logic [NodeIdWidth-1:0] upd_mem_reserve_count,
    input  logic                   mem_upd_reserve_ok,
    output logic                   upd_mem_unreserve_valid,
    output logic [NodeIdWidth-1:0] upd_mem_unreserve_count,
    output logic                   upd_mem_alloc_valid,
    input  logic                   mem_upd_alloc_ready,
    input  logic [NodeIdWidth-1:0] mem_upd_alloc_id,
    input  logic                   mem_upd_pool_quiet,

    output logic                   upd_mem_free_valid,
    output logic [NodeIdWidth-1:0] upd_mem_free_id,
    input  logic                   mem_upd_free_ready,
    output logic                   upd_mem_limbo_reserve_valid,
    output logic [            6:0] upd_mem_limbo_reserve_count,
    input  logic                   mem_upd_limbo_reserve_ok,
    output logic                   upd_mem_limbo_unreserve_valid,
    output logic [            6:0] upd_mem_limbo_unreserve_count,
    output logic [NumContexts-1:0] upd_mem_pass_active,

    output fx_fatal_t upd_fe_fatal
);

  localparam int unsigned Slots = NumUpdateSlots;
  localparam int unsigned SlotWidth = $clog2(NumUpdateSlots);
  localparam int unsigned Entries = 10;
  localparam int unsigned EntryWidth = 4;
  localparam int unsigned LatchKeyWidth = NodeIdWidth + 1;
  localparam int unsigned KindWidth = 2;
  localparam int unsigned EntryAnchor = 0;
  localparam int unsigned EntrySibling = 9;
  localparam logic [Entries-1:0] LeafEntry = Entries'(1) << 1;
  localparam logic [Entries-1:0] LeafWritten = Entries'(1) << EntryAnchor | Entries'(1) << 1 |
      Entries'(1) << EntrySibling;

  localparam logic [KindWidth-1:0] KindOverwrite = 2'd0;
  localparam logic [KindWidth-1:0] KindInsert = 2'd1;
  localparam logic [KindWidth-1:0] KindDelete = 2'd2;

  typedef enum logic [4:0] {
    SlotFree,
    SlotAnchorTry,
    SlotLatchWait,
    SlotTreeRead,
    SlotTreeWait,
    SlotNodeTry,
    SlotRead,
    SlotReadWait,
    SlotMissWait,
    SlotReserve,
    SlotRelease,
    SlotNext,
    SlotLeaf,
    SlotQuiet,
    SlotLimbo,
    SlotSiblingTry,
    SlotModifyWait,
    SlotModify,
    SlotEditRead,
    SlotEditWait,
    SlotEditMiss,
    SlotEditRun,
    SlotUnreserve,
    SlotResult,
    SlotHalt
  } fx_slot_state_e;

  // Slot registers
  fx_slot_state_e    [        Slots-1:0]                                     state_q;
  fx_slot_state_e    [        Slots-1:0]                                     after_q;
  logic              [        Slots-1:0][ CtxIdWidth-1:0]                    ctx_q;
  logic              [        Slots-1:0][  KindWidth-1:0]                    kind_q;
  logic              [        Slots-1:0][TreeIdWidth-1:0]                    tree_q;
  logic              [        Slots-1:0][   KeyWidth-1:0]                    key_q;
  logic              [        Slots-1:0][ ValueWidth-1:0]                    value_q;
  logic              [        Slots-1:0][ ValueWidth-1:0]                    old_value_q;
  logic              [        Slots-1:0][HeightWidth-1:0]                    height_q;
  logic              [        Slots-1:0][ LevelWidth-1:0]                    level_q;
  logic              [        Slots-1:0][ LevelWidth-1:0]                    work_level_q;
  logic              [        Slots-1:0][NodeIdWidth-1:0]                    next_id_q;
  logic              [        Slots-1:0][HeightWidth-1:0]                    target_q;
  logic              [        Slots-1:0][HeightWidth-1:0]                    node_held_q;
  logic              [        Slots-1:0][HeightWidth-1:0]                    limbo_held_q;
  logic              [        Slots-1:0]                                     no_space_q;
  logic              [        Slots-1:0][    Entries-1:0]                    plain_q;
  logic              [        Slots-1:0][    Entries-1:0]                    count_q;
  logic              [        Slots-1:0]                                     pass_q;
  logic              [        Slots-1:0]                                     edit_finished_q;
  logic              [        Slots-1:0][      Slots-1:0]                    older_q;

  // Latched path of each slot
  logic              [        Slots-1:0][  MaxHeight-1:0][  NodeIdWidth-1:0] path_id_q;
  logic              [        Slots-1:0][  MaxHeight-1:0][EntryIdxWidth-1:0] path_index_q;
  logic              [        Slots-1:0][  MaxHeight-1:0][    FillWidth-1:0] path_fill_q;
  logic              [        Slots-1:0][  MaxHeight-1:0][  NodeIdWidth-1:0] path_left_q;
  logic              [        Slots-1:0][  MaxHeight-1:0][  NodeIdWidth-1:0] path_right_q;
  logic              [        Slots-1:0][  MaxHeight-1:0]                    path_has_left_q;

  // Shared port state
  logic                                                                      req_valid_q;
  fx_node_req_t                                                              req_q;
  logic                                                                      count_valid_q;
  logic              [    SlotWidth-1:0]                                     count_slot_q;
  logic              [   EntryWidth-1:0]                                     count_entry_q;
  fx_count_add_t                                                             count_add_q;
  logic                                                                      result_valid_q;
  fx_result_t                                                                result_q;
  logic              [              1:0]                                     tree_pipe_valid_q;
  logic              [              1:0][  SlotWidth-1:0]                    tree_pipe_slot_q;
  logic                                                                      token_start_q;
  logic              [    SlotWidth-1:0]                                     token_slot_q;
  logic                                                                      fatal_q;

  // Requests and grants
  logic              [        Slots-1:0]                                     free_slot;
  logic              [        Slots-1:0]                                     busy_slot;
  logic                                                                      start_fire;
  logic              [    SlotWidth-1:0]                                     start_slot;
  logic              [        Slots-1:0]                                     want_try;
  logic              [        Slots-1:0]                                     want_tree;
  logic              [        Slots-1:0]                                     want_read;
  logic              [        Slots-1:0]                                     want_reserve;
  logic              [        Slots-1:0]                                     want_unreserve;
  logic              [        Slots-1:0]                                     want_limbo;
  logic              [        Slots-1:0]                                     want_limbo_return;
  logic              [        Slots-1:0]                                     want_count;
  logic              [        Slots-1:0]                                     want_plain;
  logic              [        Slots-1:0]                                     want_token;
  logic              [        Slots-1:0]                                     want_result;
  logic              [        Slots-1:0]                                     grant_try;
  logic              [        Slots-1:0]                                     grant_tree;
  logic              [        Slots-1:0]                                     grant_read;
  logic              [        Slots-1:0]                                     grant_reserve;
  logic              [        Slots-1:0]                                     grant_unreserve;
  logic              [        Slots-1:0]                                     grant_limbo;
  logic              [        Slots-1:0]                                     grant_limbo_return;
  logic              [        Slots-1:0]                                     grant_count;
  logic              [        Slots-1:0]                                     grant_plain;
  logic              [        Slots-1:0]                                     grant_token;
  logic              [        Slots-1:0]                                     grant_result;

  logic              [        Slots-1:0][HeightWidth-1:0]                    need;
  logic              [        Slots-1:0][HeightWidth-1:0]                    goal;
  logic              [        Slots-1:0][    Entries-1:0]                    above;
  logic              [        Slots-1:0][NodeIdWidth-1:0]                    sibling_id;
  logic              [        Slots-1:0]                                     sibling_left;
  logic              [        Slots-1:0][ EntryWidth-1:0]                    count_pick;
  logic              [        Slots-1:0][ EntryWidth-1:0]                    plain_pick;
  logic              [        Slots-1:0]                                     count_busy;
  logic              [        Slots-1:0]                                     safe_visit;
  logic              [        Slots-1:0]                                     underflow_leaf;
  logic              [        Slots-1:0]                                     leaf_only;
  logic              [        Slots-1:0]                                     visit_leaf_only;
  logic                                                                      edit_go;
  logic              [        Slots-1:0]                                     edit_wait;
  logic              [        Slots-1:0]                                     edit_remove;
  logic              [        Slots-1:0][NodeIdWidth-1:0]                    edit_leaf;

  // Submodule signals
  logic                                                                      try_valid;
  logic              [    SlotWidth-1:0]                                     try_slot;
  logic              [   EntryWidth-1:0]                                     try_entry;
  logic              [LatchKeyWidth-1:0]                                     try_key;
  logic                                                                      try_granted;
  logic                                                                      release_valid;
  logic              [    SlotWidth-1:0]                                     release_slot;
  logic              [   EntryWidth-1:0]                                     release_entry;
  logic                                                                      handoff_valid;
  logic              [    SlotWidth-1:0]                                     handoff_slot;
  logic              [        Slots-1:0][    Entries-1:0]                    held;

  logic                                                                      visit_valid_s1;
  logic              [    SlotWidth-1:0]                                     visit_slot_s1;
  fx_node_rsp_e                                                              visit_outcome_s1;
  logic                                                                      visit_ok_s1;
  logic              [    FillWidth-1:0]                                     visit_fill_s1;
  logic              [EntryIdxWidth-1:0]                                     visit_index_s1;
  logic              [  NodeIdWidth-1:0]                                     visit_child_s1;
  logic              [  NodeIdWidth-1:0]                                     visit_left_s1;
  logic              [  NodeIdWidth-1:0]                                     visit_right_s1;
  logic                                                                      visit_has_left_s1;
  logic              [        Slots-1:0][ LevelWidth-1:0]                    visit_level;

  logic                                                                      mod_busy;
  logic                                                                      mod_done_valid;
  logic                                                                      mod_done_cascade;
  logic              [      Entries-1:0]                                     mod_done_plain;
  logic              [      Entries-1:0]                                     mod_done_count;
  logic                                                                      mod_alloc_fire;
  logic                                                                      mod_free_fire;
  logic                                                                      mod_req_valid;
  logic              [  NodeIdWidth-1:0]                                     mod_req_id;
  logic                                                                      mod_req_taken;
  logic                                                                      mod_read_error;
  logic                                                                      mod_cmd_valid;
  fx_update_cmd_t                                                            mod_cmd;
  logic                                                                      mod_cmd_ready;
  logic                                                                      mod_result_valid;
  fx_update_result_t                                                         mod_result;
  logic                                                                      mod_result_ready;
  logic                                                                      mod_write_valid;
  fx_node_write_t                                                            mod_write;
  logic                                                                      mod_write_ready;
  logic                                                                      edit_accepted;
  logic                                                                      edit_done_valid;
  logic              [    SlotWidth-1:0]                                     edit_done_slot;

  logic                                                                      req_load;
  logic                                                                      count_accept;
  logic                                                                      count_load;
  logic                                                                      tree_data_valid;
  logic              [    SlotWidth-1:0]                                     tree_data_slot;
  logic              [        Slots-1:0]                                     wake_error;
  logic              [  NumContexts-1:0]                                     pass_mask;

  // Oldest requester first
  function automatic logic [Slots-1:0] fx_oldest(input logic [Slots-1:0] want,
                                                 input logic [Slots-1:0][Slots-1:0] older);
    logic [Slots-1:0] grant;
    for (int s = 0; s < Slots; s++) begin
      grant[s] = want[s];
      for (int t = 0; t < Slots; t++) begin
        if (want[t] && older[t][s]) grant[s] = 1'b0;
      end
    end
    return grant;
  endfunction

  function automatic logic [SlotWidth-1:0] fx_slot_of(input logic [Slots-1:0] onehot);
    logic [SlotWidth-1:0] index;
    index = '0;
    for (int s = 0; s < Slots; s++) begin
      if (onehot[s]) index = SlotWidth'(s);
    end
    return index;
  endfunction

  function automatic logic [EntryWidth-1:0] fx_lowest(input logic [Entries-1:0] mask);
    logic [EntryWidth-1:0] index;
    index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (mask[e]) index = EntryWidth'(e);
    end
    return index;
  endfunction

  // Per-slot decisions
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      free_slot[s] = (state_q[s] == SlotFree);
      busy_slot[s] = !free_slot[s];

      // Exact node need at the leaf: one per full level from the leaf up, one more at the root
      need[s] = '0;
      if (kind_q[s] == KindInsert) begin
        if (height_q[s] == '0) begin
          need[s] = HeightWidth'(1);
        end else begin
          for (int l = MaxHeight - 1; l >= 0; l--) begin
            if (HeightWidth'(l) < height_q[s]) begin
              if (path_fill_q[s][l] == FillWidth'(NodeEntries)) need[s] = need[s] + HeightWidth'(1);
              else need[s] = '0;
            end
          end
          if (need[s] == height_q[s]) need[s] = need[s] + HeightWidth'(1);
        end
      end
      goal[s] = (state_q[s] == SlotLeaf) ? need[s] : target_q[s];

      for (int e = 0; e < Entries; e++) above[s][e] = 1'b0;
      for (int l = 0; l < MaxHeight; l++) above[s][1+l] = LevelWidth'(l) > level_q[s];

      sibling_left[s] = path_has_left_q[s][work_level_q[s]+LevelWidth'(1)];
      sibling_id[s] = sibling_left[s] ? path_left_q[s][work_level_q[s]+LevelWidth'(1)] :
          path_right_q[s][work_level_q[s]+LevelWidth'(1)];
      underflow_leaf[s] = (kind_q[s] == KindDelete) && (height_q[s] > HeightWidth'(1)) &&
          (path_fill_q[s][0] == FillWidth'(MinFill));

      // Edits that stay inside a non-root leaf, or a root leaf that keeps a key
      unique case (kind_q[s])
        KindOverwrite: leaf_only[s] = height_q[s] != '0;
        KindInsert:
        leaf_only[s] = (height_q[s] != '0) && (path_fill_q[s][0] < FillWidth'(NodeEntries));
        default:
        leaf_only[s] = (height_q[s] > HeightWidth'(1)) && (path_fill_q[s][0] > FillWidth'(MinFill));
      endcase
      edit_wait[s] = (state_q[s] == SlotEditWait) ||
          ((state_q[s] == SlotReadWait) && (level_q[s] == '0));
      unique case (kind_q[s])
        KindOverwrite: visit_leaf_only[s] = 1'b1;
        KindInsert: visit_leaf_only[s] = visit_fill_s1 < FillWidth'(NodeEntries);
        default:
        visit_leaf_only[s] = (height_q[s] > HeightWidth'(1)) && (visit_fill_s1 > FillWidth'(MinFill));
      endcase
      edit_remove[s] = (kind_q[s] == KindDelete);
      edit_leaf[s]   = next_id_q[s];

      unique case (kind_q[s])
        KindOverwrite: safe_visit[s] = 1'b1;
        KindInsert: safe_visit[s] = visit_fill_s1 < FillWidth'(NodeEntries);
        default: begin
          if (HeightWidth'(level_q[s]) + HeightWidth'(1) != height_q[s]) begin
            safe_visit[s] = visit_fill_s1 > FillWidth'(MinFill);
          end else if (level_q[s] == '0) begin
            safe_visit[s] = visit_fill_s1 >= FillWidth'(2);
          end else begin
            safe_visit[s] = visit_fill_s1 > FillWidth'(2);
          end
        end
      endcase

      want_try[s] = (state_q[s] == SlotAnchorTry) || (state_q[s] == SlotNodeTry) ||
          (state_q[s] == SlotSiblingTry);
      want_tree[s] = (state_q[s] == SlotTreeRead);
      // Leaf reads hold back while the structural engine waits for the datapath
      want_read[s] = (state_q[s] == SlotRead) || ((state_q[s] == SlotEditRead) && !mod_cmd_valid);
      want_reserve[s] = ((state_q[s] == SlotReserve) || (state_q[s] == SlotLeaf)) &&
          (goal[s] > node_held_q[s]);
      want_unreserve[s] = (((state_q[s] == SlotReserve) || (state_q[s] == SlotLeaf)) &&
          (goal[s] < node_held_q[s])) || (((state_q[s] == SlotUnreserve) ||
          (state_q[s] == SlotQuiet)) && (node_held_q[s] != '0));
      want_limbo[s] = (state_q[s] == SlotLimbo);
      want_limbo_return[s] = (state_q[s] == SlotUnreserve) && (limbo_held_q[s] != '0);
      want_count[s] = (state_q[s] == SlotRelease) && (count_q[s] != '0);
      want_plain[s] = (state_q[s] == SlotRelease) && (plain_q[s] != '0);
      want_token[s] = (state_q[s] == SlotModifyWait);
      want_result[s] = (state_q[s] == SlotResult);
      count_pick[s] = fx_lowest(count_q[s]);
      plain_pick[s] = fx_lowest(plain_q[s]);
      count_busy[s] = count_valid_q && (count_slot_q == SlotWidth'(s)) && !count_accept;
      visit_level[s] = level_q[s];
    end
  end

  // Arbitration
  assign count_accept = count_valid_q && cache_upd_count_add_ready;
  assign count_load = !count_valid_q || count_accept;
  assign req_load = !req_valid_q || cache_upd_req_ready;
  assign mod_req_taken = req_load && mod_req_valid;

  assign grant_try = fx_oldest(want_try, older_q);
  assign grant_tree = fx_oldest(want_tree, older_q);
  assign grant_read = (req_load && !mod_req_valid) ? fx_oldest(want_read, older_q) : '0;
  assign grant_reserve = fx_oldest(want_reserve, older_q);
  assign grant_unreserve = fx_oldest(want_unreserve, older_q);
  assign grant_limbo = fx_oldest(want_limbo, older_q);
  assign grant_limbo_return = fx_oldest(want_limbo_return, older_q);
  assign grant_count = count_load ? fx_oldest(want_count, older_q) : '0;
  assign grant_plain = !count_accept ? fx_oldest(want_plain, older_q) : '0;
  assign grant_token = (!mod_busy && !token_start_q) ? fx_oldest(want_token, older_q) : '0;
  assign grant_result = (!result_valid_q || disp_upd_result_ready) ? fx_oldest(
      want_result, older_q
  ) : '0;

  // Latch try
  assign try_valid = want_try != '0;
  assign try_slot = fx_slot_of(grant_try);
  always_comb begin
    try_entry = EntryWidth'(EntrySibling);
    try_key   = {1'b0, sibling_id[try_slot]};
    if (state_q[try_slot] == SlotAnchorTry) begin
      try_entry = EntryWidth'(EntryAnchor);
      try_key   = {1'b1, (NodeIdWidth - TreeIdWidth)'(0), tree_q[try_slot]};
    end else if (state_q[try_slot] == SlotNodeTry) begin
      try_entry = EntryWidth'(1) + EntryWidth'(level_q[try_slot]);
      try_key   = {1'b0, next_id_q[try_slot]};
    end
  end

  // Release port
  assign release_valid = count_accept || (grant_plain != '0);
  assign release_slot  = count_accept ? count_slot_q : fx_slot_of(grant_plain);
  assign release_entry = count_accept ? count_entry_q : plain_pick[fx_slot_of(grant_plain)];

  fx_update_latch u_latch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_latch_try_valid    (try_valid),
      .slot_latch_try_slot     (try_slot),
      .slot_latch_try_entry    (try_entry),
      .slot_latch_try_key      (try_key),
      .latch_slot_try_granted  (try_granted),
      .slot_latch_release_valid(release_valid),
      .slot_latch_release_slot (release_slot),
      .slot_latch_release_entry(release_entry),
      .slot_latch_older        (older_q),
      .latch_slot_handoff_valid(handoff_valid),
      .latch_slot_handoff_slot (handoff_slot),
      .latch_slot_held         (held)
  );

  fx_update_visit u_visit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cache_upd_rsp_valid   (cache_upd_rsp_valid),
      .cache_upd_rsp         (cache_upd_rsp),
      .slot_visit_key        (key_q),
      .slot_visit_tree       (tree_q),
      .slot_visit_level      (visit_level),
      .visit_slot_valid_s1   (visit_valid_s1),
      .visit_slot_slot_s1    (visit_slot_s1),
      .visit_slot_outcome_s1 (visit_outcome_s1),
      .visit_slot_ok_s1      (visit_ok_s1),
      .visit_slot_fill_s1    (visit_fill_s1),
      .visit_slot_index_s1   (visit_index_s1),
      .visit_slot_child_s1   (visit_child_s1),
      .visit_slot_left_s1    (visit_left_s1),
      .visit_slot_right_s1   (visit_right_s1),
      .visit_slot_has_left_s1(visit_has_left_s1)
  );

  fx_update_modify u_modify (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_mod_start             (token_start_q),
      .slot_mod_slot              (token_slot_q),
      .slot_mod_kind              (kind_q[token_slot_q]),
      .slot_mod_tree              (tree_q[token_slot_q]),
      .slot_mod_key               (key_q[token_slot_q]),
      .slot_mod_value             (value_q[token_slot_q]),
      .slot_mod_height            (height_q[token_slot_q]),
      .slot_mod_level             (work_level_q[token_slot_q]),
      .slot_mod_path_id           (path_id_q[token_slot_q]),
      .slot_mod_path_index        (path_index_q[token_slot_q]),
      .slot_mod_path_fill         (path_fill_q[token_slot_q]),
      .slot_mod_sibling_id        (sibling_id[token_slot_q]),
      .slot_mod_sibling_left      (sibling_left[token_slot_q]),
      .slot_mod_held              (held[token_slot_q]),
      .mod_slot_busy              (mod_busy),
      .mod_slot_done_valid        (mod_done_valid),
      .mod_slot_done_cascade      (mod_done_cascade),
      .mod_slot_done_plain        (mod_done_plain),
      .mod_slot_done_count        (mod_done_count),
      .mod_slot_alloc_fire        (mod_alloc_fire),
      .mod_slot_free_fire         (mod_free_fire),
      .mod_req_valid              (mod_req_valid),
      .mod_req_id                 (mod_req_id),
      .mod_req_taken              (mod_req_taken),
      .cache_upd_rsp_valid        (cache_upd_rsp_valid),
      .cache_upd_rsp              (cache_upd_rsp),
      .cache_wake_valid           (cache_wake_valid),
      .cache_wake                 (cache_wake),
      .mod_edit_cmd_valid         (mod_cmd_valid),
      .mod_edit_cmd               (mod_cmd),
      .edit_mod_cmd_ready         (mod_cmd_ready),
      .edit_mod_result_valid      (mod_result_valid),
      .edit_mod_result            (mod_result),
      .mod_edit_result_ready      (mod_result_ready),
      .mod_edit_write_valid       (mod_write_valid),
      .mod_edit_write             (mod_write),
      .edit_mod_write_ready       (mod_write_ready),
      .upd_cache_tree_update_valid(upd_cache_tree_update_valid),
      .upd_cache_tree_update      (upd_cache_tree_update),
      .upd_mem_alloc_valid        (upd_mem_alloc_valid),
      .mem_upd_alloc_ready        (mem_upd_alloc_ready),
      .mem_upd_alloc_id           (mem_upd_alloc_id),
      .upd_mem_free_valid         (upd_mem_free_valid),
      .upd_mem_free_id            (upd_mem_free_id),
      .mem_upd_free_ready         (mem_upd_free_ready),
      .mod_read_error             (mod_read_error)
  );

  // A leaf visit goes straight to its edit unless the structural engine waits for the datapath
  assign edit_go = (state_q[visit_slot_s1] == SlotEditWait) || (!mod_cmd_valid && visit_ok_s1 &&
      (visit_outcome_s1 == RspHit) && visit_leaf_only[visit_slot_s1]);

  fx_update_edit u_edit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cache_upd_rsp_valid  (cache_upd_rsp_valid),
      .cache_upd_rsp        (cache_upd_rsp),
      .slot_edit_wait       (edit_wait),
      .slot_edit_go         (edit_go),
      .slot_edit_remove     (edit_remove),
      .slot_edit_tree       (tree_q),
      .slot_edit_key        (key_q),
      .slot_edit_value      (value_q),
      .slot_edit_leaf       (edit_leaf),
      .edit_slot_accepted   (edit_accepted),
      .edit_slot_done_valid (edit_done_valid),
      .edit_slot_done_slot  (edit_done_slot),
      .mod_edit_cmd_valid   (mod_cmd_valid),
      .mod_edit_cmd         (mod_cmd),
      .edit_mod_cmd_ready   (mod_cmd_ready),
      .edit_mod_result_valid(mod_result_valid),
      .edit_mod_result      (mod_result),
      .mod_edit_result_ready(mod_result_ready),
      .mod_edit_write_valid (mod_write_valid),
      .mod_edit_write       (mod_write),
      .edit_mod_write_ready (mod_write_ready),
      .upd_cache_write_valid(upd_cache_write_valid),
      .upd_cache_write      (upd_cache_write),
      .cache_upd_write_ready(cache_upd_write_ready)
  );

  // Start
  assign upd_disp_start_ready = free_slot != '0;
  assign start_fire = disp_upd_start_valid && upd_disp_start_ready;
  always_comb begin
    start_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (free_slot[s]) start_slot = SlotWidth'(s);
    end
  end

  // Tree table reads
  assign upd_cache_tree_read_valid = want_tree != '0;
  assign upd_cache_tree_read_tree = tree_q[fx_slot_of(grant_tree)];
  assign tree_data_valid = tree_pipe_valid_q[1];
  assign tree_data_slot = tree_pipe_slot_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_pipe_valid_q <= '0;
      tree_pipe_slot_q  <= '0;
    end else begin
      tree_pipe_valid_q <= {tree_pipe_valid_q[0], upd_cache_tree_read_valid};
      tree_pipe_slot_q  <= {tree_pipe_slot_q[0], fx_slot_of(grant_tree)};
    end
  end

  // Node request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (req_load) begin
      req_valid_q <= mod_req_valid || (grant_read != '0);
      req_q.kind  <= AccessLatchedRead;
      if (mod_req_valid) begin
        req_q.requester <= RequesterWidth'(RequesterUpdateBase) + RequesterWidth'(token_slot_q);
        req_q.id <= mod_req_id;
      end else begin
        req_q.requester <= RequesterWidth'(RequesterUpdateBase) + RequesterWidth'(fx_slot_of(
            grant_read
        ));
        req_q.id <= next_id_q[fx_slot_of(grant_read)];
      end
    end
  end

  assign upd_cache_req_valid = req_valid_q;
  assign upd_cache_req = req_q;

  // Count-add register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_slot_q  <= '0;
      count_entry_q <= '0;
      count_add_q   <= '0;
    end else if (count_load) begin
      count_valid_q <= grant_count != '0;
      count_slot_q <= fx_slot_of(grant_count);
      count_entry_q <= count_pick[fx_slot_of(grant_count)];
      count_add_q.id <= path_id_q[fx_slot_of(
          grant_count
      )][count_pick[fx_slot_of(
          grant_count
      )]-EntryWidth'(1)];
      count_add_q.entry <= path_index_q[fx_slot_of(
          grant_count
      )][count_pick[fx_slot_of(
          grant_count
      )]-EntryWidth'(1)];
      count_add_q.delta <= (kind_q[fx_slot_of(grant_count)] == KindDelete) ? '1 : CountWidth'(1);
    end
  end

  assign upd_cache_count_add_valid = count_valid_q;
  assign upd_cache_count_add = count_add_q;

  // Node reservations
  assign upd_mem_reserve_valid = grant_reserve != '0;
  assign upd_mem_reserve_count = NodeIdWidth'(goal[fx_slot_of(
      grant_reserve
  )] - node_held_q[fx_slot_of(
      grant_reserve
  )]);
  assign upd_mem_unreserve_valid = grant_unreserve != '0;
  always_comb begin
    if ((state_q[fx_slot_of(
            grant_unreserve
        )] == SlotReserve) || (state_q[fx_slot_of(
            grant_unreserve
        )] == SlotLeaf)) begin
      upd_mem_unreserve_count = NodeIdWidth
          '(node_held_q[fx_slot_of(grant_unreserve)] - goal[fx_slot_of(grant_unreserve)]);
    end else begin
      upd_mem_unreserve_count = NodeIdWidth'(node_held_q[fx_slot_of(grant_unreserve)]);
    end
  end

  // Limbo reservations
  assign upd_mem_limbo_reserve_valid = grant_limbo != '0;
  assign upd_mem_limbo_reserve_count = 7'(target_q[fx_slot_of(
      grant_limbo
  )] - limbo_held_q[fx_slot_of(
      grant_limbo
  )]);
  assign upd_mem_limbo_unreserve_valid = grant_limbo_return != '0;
  assign upd_mem_limbo_unreserve_count = 7'(limbo_held_q[fx_slot_of(grant_limbo_return)]);

  // Results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else if (!result_valid_q || disp_upd_result_ready) begin
      result_valid_q <= grant_result != '0;
      result_q.ctx <= ctx_q[fx_slot_of(grant_result)];
      result_q.status <= no_space_q[fx_slot_of(grant_result)] ? StatusNoSpace : StatusOk;
      result_q.changed <= !no_space_q[fx_slot_of(grant_result)];
      result_q.replaced <= kind_q[fx_slot_of(grant_result)] == KindOverwrite;
      result_q.key <= no_space_q[fx_slot_of(grant_result)] ? '0 : key_q[fx_slot_of(grant_result)];
      result_q.value <= (kind_q[fx_slot_of(
          grant_result
      )] == KindInsert) ? '0 : old_value_q[fx_slot_of(
          grant_result
      )];
    end
  end

  assign upd_disp_result_valid = result_valid_q;
  assign upd_disp_result = result_q;

  // Modify token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_start_q <= 1'b0;
      token_slot_q  <= '0;
    end else begin
      token_start_q <= grant_token != '0;
      if (grant_token != '0) token_slot_q <= fx_slot_of(grant_token);
    end
  end

  // Slot age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (start_fire) begin
      for (int s = 0; s < Slots; s++) begin
        older_q[start_slot][s] <= 1'b0;
        older_q[s][start_slot] <= busy_slot[s];
      end
    end
  end

  // Wakes of slots parked on a cache miss
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      wake_error[s] = cache_wake_valid && cache_wake.error &&
          ((state_q[s] == SlotMissWait) || (state_q[s] == SlotEditMiss)) &&
          cache_wake.mask[RequesterUpdateBase+s];
    end
  end

  // Slot control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: SlotFree};
      after_q <= '{default: SlotFree};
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
      target_q <= '0;
      node_held_q <= '0;
      limbo_held_q <= '0;
      no_space_q <= '0;
      plain_q <= '0;
      count_q <= '0;
      pass_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        unique case (state_q[s])
          SlotFree: begin
            if (start_fire && start_slot == SlotWidth'(s)) begin
              ctx_q[s] <= disp_upd_start.op.ctx;
              tree_q[s] <= disp_upd_start.op.tree_a;
              key_q[s] <= disp_upd_start.op.key;
              value_q[s] <= disp_upd_start.op.value;
              old_value_q[s] <= disp_upd_start.old_value;
              if (disp_upd_start.op.opcode == OpDelete) kind_q[s] <= KindDelete;
              else if (disp_upd_start.found) kind_q[s] <= KindOverwrite;
              else kind_q[s] <= KindInsert;
              node_held_q[s] <= '0;
              limbo_held_q[s] <= '0;
              no_space_q[s] <= 1'b0;
              state_q[s] <= SlotAnchorTry;
            end
          end

          SlotAnchorTry, SlotNodeTry, SlotSiblingTry: begin
            if (grant_try[s]) begin
              if (state_q[s] == SlotAnchorTry) after_q[s] <= SlotTreeRead;
              else if (state_q[s] == SlotNodeTry) after_q[s] <= SlotRead;
              else after_q[s] <= SlotModifyWait;
              if (try_granted) begin
                if (state_q[s] == SlotAnchorTry) state_q[s] <= SlotTreeRead;
                else if (state_q[s] == SlotNodeTry) state_q[s] <= SlotRead;
                else state_q[s] <= SlotModifyWait;
              end else begin
                state_q[s] <= SlotLatchWait;
              end
            end
          end

          SlotLatchWait: begin
            if (handoff_valid && handoff_slot == SlotWidth'(s)) state_q[s] <= after_q[s];
          end

          SlotTreeRead: begin
            if (grant_tree[s]) begin
              pass_q[s]  <= 1'b1;
              state_q[s] <= SlotTreeWait;
            end
          end

          SlotTreeWait: begin
            if (tree_data_valid && tree_data_slot == SlotWidth'(s)) begin
              height_q[s]  <= cache_upd_tree_read.tree.height;
              level_q[s]   <= LevelWidth'(cache_upd_tree_read.tree.height - HeightWidth'(1));
              next_id_q[s] <= cache_upd_tree_read.tree.root;
              if (kind_q[s] == KindDelete && cache_upd_tree_read.tree.height > limbo_held_q[s]) begin
                // The tree grew since the limbo reservation, so we drop the anchor and reserve more
                target_q[s] <= cache_upd_tree_read.tree.height;
                plain_q[s]  <= held[s];
                count_q[s]  <= '0;
                after_q[s]  <= SlotLimbo;
                state_q[s]  <= SlotRelease;
              end else if (cache_upd_tree_read.tree.height == '0) begin
                level_q[s] <= '0;
                state_q[s] <= SlotLeaf;
              end else begin
                state_q[s] <= SlotNodeTry;
              end
            end
          end

          SlotRead: begin
            if (grant_read[s]) state_q[s] <= SlotReadWait;
          end

          SlotReadWait: begin
            if (visit_valid_s1 && visit_slot_s1 == SlotWidth'(s)) begin
              unique case (visit_outcome_s1)
                RspHit: begin
                  if (!visit_ok_s1) begin
                    plain_q[s] <= held[s];
                    count_q[s] <= '0;
                    after_q[s] <= SlotAnchorTry;
                    state_q[s] <= SlotRelease;
                  end else if (level_q[s] == '0 && edit_accepted) begin
                    // The leaf is safe, so the ancestors go while its edit is in the datapath
                    plain_q[s] <= held[s] & ~LeafEntry;
                    count_q[s] <= '0;
                    if (kind_q[s] != KindOverwrite) begin
                      plain_q[s] <= held[s] & LeafWritten & ~LeafEntry;
                      count_q[s] <= held[s] & ~LeafWritten;
                    end
                    after_q[s] <= SlotEditRun;
                    state_q[s] <= SlotRelease;
                  end else begin
                    next_id_q[s] <= visit_child_s1;
                    target_q[s]  <= (kind_q[s] == KindInsert) ? HeightWidth'(level_q[s]) : '0;
                    state_q[s]   <= safe_visit[s] ? SlotReserve : SlotNext;
                  end
                end
                RspParked: state_q[s] <= SlotMissWait;
                default:   state_q[s] <= SlotRead;
              endcase
            end
          end

          SlotMissWait: begin
            if (wake_error[s]) begin
              state_q[s] <= SlotHalt;
            end else if (cache_wake_valid && cache_wake.mask[RequesterUpdateBase+s]) begin
              state_q[s] <= SlotRead;
            end
          end

          SlotReserve: begin
            // A failed reservation keeps the ancestors latched and the earlier reservation
            if (goal[s] == node_held_q[s] || grant_unreserve[s] ||
                (grant_reserve[s] && mem_upd_reserve_ok)) begin
              node_held_q[s] <= goal[s];
              plain_q[s] <= held[s] & (above[s] | (Entries'(1) << EntryAnchor));
              count_q[s] <= '0;
              if (kind_q[s] != KindOverwrite) begin
                plain_q[s] <= held[s] & (Entries'(1) << EntryAnchor);
                count_q[s] <= held[s] & above[s];
              end
              after_q[s] <= SlotNext;
              state_q[s] <= SlotRelease;
            end else if (grant_reserve[s]) begin
              state_q[s] <= SlotNext;
            end
          end

          SlotNext: begin
            if (level_q[s] == '0) begin
              state_q[s] <= SlotLeaf;
            end else begin
              level_q[s] <= level_q[s] - LevelWidth'(1);
              state_q[s] <= SlotNodeTry;
            end
          end

          SlotLeaf: begin
            if (goal[s] == node_held_q[s] || grant_unreserve[s] ||
                (grant_reserve[s] && mem_upd_reserve_ok)) begin
              node_held_q[s] <= goal[s];
              work_level_q[s] <= '0;
              next_id_q[s] <= path_id_q[s][0];
              if (underflow_leaf[s]) state_q[s] <= SlotSiblingTry;
              else if (leaf_only[s]) state_q[s] <= SlotEditRead;
              else state_q[s] <= SlotModifyWait;
            end else if (grant_reserve[s]) begin
              // NO_SPACE only with the pool quiet, otherwise wait for it without latches
              no_space_q[s] <= mem_upd_pool_quiet;
              plain_q[s] <= held[s];
              count_q[s] <= '0;
              after_q[s] <= mem_upd_pool_quiet ? SlotUnreserve : SlotQuiet;
              state_q[s] <= SlotRelease;
            end
          end

          SlotQuiet: begin
            if (grant_unreserve[s]) node_held_q[s] <= '0;
            if (node_held_q[s] == '0 && mem_upd_pool_quiet) state_q[s] <= SlotAnchorTry;
          end

          SlotLimbo: begin
            if (grant_limbo[s] && mem_upd_limbo_reserve_ok) begin
              limbo_held_q[s] <= target_q[s];
              state_q[s] <= SlotAnchorTry;
            end
          end

          SlotModifyWait: begin
            if (grant_token[s]) state_q[s] <= SlotModify;
          end

          SlotModify: begin
            if (mod_done_valid && token_slot_q == SlotWidth'(s)) begin
              plain_q[s] <= mod_done_plain;
              count_q[s] <= mod_done_count;
              if (mod_done_cascade) begin
                work_level_q[s] <= work_level_q[s] + LevelWidth'(1);
                after_q[s] <= SlotSiblingTry;
              end else begin
                after_q[s] <= SlotUnreserve;
              end
              state_q[s] <= SlotRelease;
            end
            if (mod_alloc_fire && token_slot_q == SlotWidth'(s)) begin
              node_held_q[s] <= node_held_q[s] - HeightWidth'(1);
            end
            if (mod_free_fire && token_slot_q == SlotWidth'(s)) begin
              limbo_held_q[s] <= limbo_held_q[s] - HeightWidth'(1);
            end
            if (mod_read_error && token_slot_q == SlotWidth'(s)) state_q[s] <= SlotHalt;
          end

          SlotEditRead: begin
            if (grant_read[s]) state_q[s] <= SlotEditWait;
          end

          SlotEditWait: begin
            if (visit_valid_s1 && visit_slot_s1 == SlotWidth'(s)) begin
              unique case (visit_outcome_s1)
                RspHit:    state_q[s] <= edit_accepted ? SlotEditRun : SlotEditRead;
                RspParked: state_q[s] <= SlotEditMiss;
                default:   state_q[s] <= SlotEditRead;
              endcase
            end
          end

          SlotEditMiss: begin
            if (wake_error[s]) begin
              state_q[s] <= SlotHalt;
            end else if (cache_wake_valid && cache_wake.mask[RequesterUpdateBase+s]) begin
              state_q[s] <= SlotEditRead;
            end
          end

          SlotEditRun: begin
            if (edit_finished_q[s] || (edit_done_valid && edit_done_slot == SlotWidth'(s))) begin
              plain_q[s] <= held[s];
              count_q[s] <= '0;
              if (kind_q[s] != KindOverwrite) begin
                plain_q[s] <= held[s] & LeafWritten;
                count_q[s] <= held[s] & ~LeafWritten;
              end
              after_q[s] <= SlotUnreserve;
              state_q[s] <= SlotRelease;
            end
          end

          SlotRelease: begin
            if (grant_count[s]) count_q[s][count_pick[s]] <= 1'b0;
            if (grant_plain[s]) plain_q[s][plain_pick[s]] <= 1'b0;
            if (plain_q[s] == '0 && count_q[s] == '0 && !count_busy[s]) begin
              state_q[s] <= after_q[s];
            end
          end

          SlotUnreserve: begin
            if (grant_unreserve[s]) node_held_q[s] <= '0;
            if (grant_limbo_return[s]) limbo_held_q[s] <= '0;
            if ((node_held_q[s] == '0 || grant_unreserve[s]) &&
                (limbo_held_q[s] == '0 || grant_limbo_return[s])) begin
              state_q[s] <= SlotResult;
            end
          end

          SlotResult: begin
            if (grant_result[s]) state_q[s] <= SlotFree;
          end

          default: begin
            state_q[s] <= SlotHalt;
          end
        endcase

        // A slot is in its pass from the tree table read until its last latch is released
        if (state_q[s] == SlotRelease && plain_q[s] == '0 && count_q[s] == '0 &&
            !count_busy[s] && (after_q[s] == SlotQuiet || after_q[s] == SlotLimbo ||
            after_q[s] == SlotUnreserve)) begin
          pass_q[s] <= 1'b0;
        end
      end
    end
  end

  // Edits that finish while their slot still releases the ancestors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_finished_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (state_q[s] == SlotEditRun) begin
          edit_finished_q[s] <= 1'b0;
        end else if (edit_done_valid && edit_done_slot == SlotWidth'(s)) begin
          edit_finished_q[s] <= 1'b1;
        end
      end
    end
  end

  // Path records, reset so that the datapath never sees unknown ids of unused levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_id_q <= '0;
      path_index_q <= '0;
      path_fill_q <= '0;
      path_left_q <= '0;
      path_right_q <= '0;
      path_has_left_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (state_q[s] == SlotReadWait && visit_valid_s1 && visit_slot_s1 == SlotWidth'(s) &&
          visit_outcome_s1 == RspHit && visit_ok_s1) begin
          path_id_q[s][level_q[s]] <= next_id_q[s];
          path_index_q[s][level_q[s]] <= visit_index_s1;
          path_fill_q[s][level_q[s]] <= visit_fill_s1;
          path_left_q[s][level_q[s]] <= visit_left_s1;
          path_right_q[s][level_q[s]] <= visit_right_s1;
          path_has_left_q[s][level_q[s]] <= visit_has_left_s1;
        end
      end
    end
  end

  // Pass mask and fatal pulse
  always_comb begin
    pass_mask = '0;
    for (int s = 0; s < Slots; s++) begin
      if (pass_q[s]) pass_mask[ctx_q[s]] = 1'b1;
    end
  end

  assign upd_mem_pass_active = pass_mask;

  logic unused_tree_read;
  assign unused_tree_read = ^{cache_upd_tree_read.path, cache_upd_tree_read.tree.version,
                              cache_upd_tree_read.tree.busy, cache_upd_tree_read.tree.pin};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= (wake_error != '0) || mod_read_error;
    end
  end

  always_comb begin
    upd_fe_fatal = '0;
    upd_fe_fatal.modify_read_error = fatal_q;
  end

endmodule
