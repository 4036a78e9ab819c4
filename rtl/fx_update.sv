// Update engine for INSERT and DELETE after their first pass. Each op takes
// one of eight slots and asks for its tree's latch, shared for an edit inside
// one leaf, local on the parent for a split whose parent has room and
// exclusive for any other structural change. A leaf edit latches only its
// leaf and adds its count delta to the ancestors from its saved path. Descents
// of all slots interleave on shared ports, edits inside one leaf overlap in
// fx_update_edit, and structural changes run one slot at a time in
// fx_update_modify.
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
    input  logic           cache_upd_count_add_done,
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
    output logic [NumContexts-1:0][TreeIdWidth-1:0] upd_mem_pass_tree,
    output logic [TreeIdWidth-1:0] upd_mem_free_tree,

    // First pass paths in the search pipeline
    input  logic           [NumContexts-1:0] search_upd_pass_valid,
    output logic                             upd_search_pass_read_valid,
    output logic           [ CtxIdWidth-1:0] upd_search_pass_read_ctx,
    output logic           [ LevelWidth-1:0] upd_search_pass_read_level,
    input  fx_pass_level_t                   search_upd_pass_level,

    output fx_fatal_t upd_fe_fatal,
    output logic      upd_fe_tree_fault
);

  localparam int unsigned Slots = NumUpdateSlots;
  localparam int unsigned SlotWidth = $clog2(NumUpdateSlots);
  localparam int unsigned KindWidth = UpdateKindWidth;

  // Slot fields
  logic              [        Slots-1:0]                                       free_slot;
  logic              [        Slots-1:0]                                       busy_slot;
  logic              [        Slots-1:0]                                       pass_slot;
  logic              [        Slots-1:0]                                       wake_error;
  logic              [        Slots-1:0]                                       exclusive_slot;
  logic              [        Slots-1:0][   CtxIdWidth-1:0]                    ctx;
  logic              [        Slots-1:0][    KindWidth-1:0]                    kind;
  logic              [        Slots-1:0][  TreeIdWidth-1:0]                    tree;
  logic              [        Slots-1:0][     KeyWidth-1:0]                    key;
  logic              [        Slots-1:0][   ValueWidth-1:0]                    value;
  logic              [        Slots-1:0][   ValueWidth-1:0]                    old_value;
  logic              [        Slots-1:0]                                       no_space;
  logic              [        Slots-1:0][  HeightWidth-1:0]                    height;
  logic              [        Slots-1:0][   LevelWidth-1:0]                    level;
  logic              [        Slots-1:0][   LevelWidth-1:0]                    work_level;
  logic              [        Slots-1:0][  NodeIdWidth-1:0]                    next_id;
  logic              [        Slots-1:0][  HeightWidth-1:0]                    goal;
  logic              [        Slots-1:0][  HeightWidth-1:0]                    target;
  logic              [        Slots-1:0][  HeightWidth-1:0]                    node_held;
  logic              [        Slots-1:0][  HeightWidth-1:0]                    limbo_held;
  logic              [        Slots-1:0]                                       unreserve_part;
  logic              [        Slots-1:0][    MaxHeight-1:0][  NodeIdWidth-1:0] path_id;
  logic              [        Slots-1:0][    MaxHeight-1:0][EntryIdxWidth-1:0] path_index;
  logic              [        Slots-1:0][    MaxHeight-1:0][    FillWidth-1:0] path_fill;
  logic              [        Slots-1:0][  NodeIdWidth-1:0]                    sibling_id;
  logic              [        Slots-1:0]                                       sibling_left;
  logic              [        Slots-1:0][   LevelWidth-1:0]                    count_pick;
  logic              [        Slots-1:0][    MaxHeight-1:0]                    count_left;
  logic              [        Slots-1:0]                                       edit_wait;
  logic              [        Slots-1:0]                                       edit_reread;
  logic              [        Slots-1:0]                                       edit_remove;
  logic              [        Slots-1:0]                                       visit_leaf_only;
  logic              [        Slots-1:0][        Slots-1:0]                    older;

  // Wants and grants
  logic              [        Slots-1:0]                                       want_try;
  logic              [        Slots-1:0]                                       want_tree;
  logic              [        Slots-1:0]                                       want_read;
  logic              [        Slots-1:0]                                       want_reserve;
  logic              [        Slots-1:0]                                       want_unreserve;
  logic              [        Slots-1:0]                                       want_limbo;
  logic              [        Slots-1:0]                                       want_limbo_return;
  logic              [        Slots-1:0]                                       want_count;
  logic              [        Slots-1:0]                                       want_plain;
  logic              [        Slots-1:0]                                       want_token;
  logic              [        Slots-1:0]                                       want_result;
  logic              [        Slots-1:0]                                       grant_try;
  logic              [        Slots-1:0]                                       grant_tree;
  logic              [        Slots-1:0]                                       grant_read;
  logic              [        Slots-1:0]                                       grant_reserve;
  logic              [        Slots-1:0]                                       grant_unreserve;
  logic              [        Slots-1:0]                                       grant_limbo;
  logic              [        Slots-1:0]                                       grant_limbo_return;
  logic                                                                          pool_quiet;
  logic              [        Slots-1:0]                                       grant_count;
  logic              [        Slots-1:0]                                       grant_plain;
  logic              [        Slots-1:0]                                       grant_token;
  logic              [        Slots-1:0]                                       grant_result;
  logic              [        Slots-1:0]                                       count_busy;
  logic                                                                        tree_data_valid;
  logic              [    SlotWidth-1:0]                                       tree_data_slot;
  logic                                                                        token_start;
  logic              [    SlotWidth-1:0]                                       token_slot;

  // Start, latches and releases
  logic                                                                        start_fire;
  logic              [    SlotWidth-1:0]                                       start_slot;
  logic                                                                        try_valid;
  logic              [    SlotWidth-1:0]                                       try_slot;
  logic              [  NodeIdWidth-1:0]                                       try_key;
  logic                                                                        try_granted;
  logic                                                                        release_valid;
  logic              [    SlotWidth-1:0]                                       release_slot;
  logic              [  NodeIdWidth-1:0]                                       release_key;
  logic                                                                        handoff_valid;
  logic              [    SlotWidth-1:0]                                       handoff_slot;
  logic              [        Slots-1:0][  LeafLatches-1:0]                    held;
  logic              [        Slots-1:0][  LeafLatches-1:0][  NodeIdWidth-1:0] latch_key;
  logic              [        Slots-1:0][  NodeIdWidth-1:0]                    leaf_key;

  // Tree latches
  logic              [        Slots-1:0]                                       tlatch_request;
  logic              [        Slots-1:0]                                       tlatch_exclusive;
  logic              [        Slots-1:0]                                       tlatch_local;
  logic              [        Slots-1:0]                                       tlatch_named;
  logic              [        Slots-1:0][  NodeIdWidth-1:0]                    tlatch_parent;
  logic              [        Slots-1:0]                                       tlatch_release;
  logic              [        Slots-1:0]                                       tlatch_reask;
  logic              [        Slots-1:0]                                       tlatch_grant;
  logic              [        Slots-1:0]                                       tlatch_held;
  logic              [        Slots-1:0]                                       tlatch_held_exclusive;
  logic              [        Slots-1:0]                                       tlatch_held_local;
  logic              [        Slots-1:0]                                       tlatch_held_named;
  logic              [        Slots-1:0][  TreeIdWidth-1:0]                    tlatch_tree;
  logic              [        Slots-1:0][  NodeIdWidth-1:0]                    tlatch_held_parent;

  // Node visits
  logic                                                                        visit_valid_s1;
  logic              [    SlotWidth-1:0]                                       visit_slot_s1;
  fx_node_rsp_e                                                                visit_outcome_s1;
  logic                                                                        visit_ok_s1;
  logic              [    FillWidth-1:0]                                       visit_fill_s1;
  logic              [EntryIdxWidth-1:0]                                       visit_index_s1;
  logic              [  NodeIdWidth-1:0]                                       visit_child_s1;
  logic              [  NodeIdWidth-1:0]                                       visit_sibling_s1;
  logic                                                                        visit_has_left_s1;

  // Structural engine and leaf edits
  logic                                                                        mod_busy;
  logic                                                                        mod_ending;
  logic              [    SlotWidth-1:0]                                       mod_owner;
  logic                                                                        mod_done_valid;
  logic                                                                        mod_done_cascade;
  logic                                                                        mod_done_fault;
  logic              [    MaxHeight-1:0]                                       mod_done_count;
  logic                                                                        mod_early_valid;
  logic              [    MaxHeight-1:0]                                       mod_count_early;
  logic                                                                        mod_alloc_fire;
  logic                                                                        mod_free_fire;
  logic                                                                        mod_req_valid;
  logic                                                                        mod_req_engine;
  logic              [  NodeIdWidth-1:0]                                       mod_req_id;
  logic                                                                        mod_req_taken;
  logic                                                                        mod_read_error;
  logic                                                                        mod_cmd_valid;
  fx_update_cmd_t                                                              mod_cmd;
  logic                                                                        mod_cmd_ready;
  logic                                                                        mod_result_valid;
  logic                                                                        mod_result_next;
  logic                                                                        mod_first_final;
  fx_update_result_t                                                           mod_result;
  logic                                                                        mod_result_ready;
  logic                                                                        mod_write_valid;
  fx_node_write_t                                                              mod_write;
  logic                                                                        mod_write_ready;
  logic                                                                        edit_go;
  logic                                                                        edit_accepted;
  logic                                                                        presence_bad;
  logic              [        Slots-1:0]                                       expect_found;
  logic                                                                        edit_done_valid;
  logic              [    SlotWidth-1:0]                                       edit_done_slot;

  logic                                                                        fatal_q;
  logic              [  NumContexts-1:0]                                       pass_mask;

  // Start
  assign busy_slot = ~free_slot;
  assign upd_disp_start_ready = free_slot != '0;
  assign start_fire = disp_upd_start_valid && upd_disp_start_ready;
  always_comb begin
    start_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (free_slot[s]) start_slot = SlotWidth'(s);
    end
  end

  // First pass paths
  logic [Slots-1:0]                   pass_loading;
  logic [Slots-1:0]                   pass_usable;
  logic [Slots-1:0]                   pass_rooted;
  logic [Slots-1:0][VersionWidth-1:0] pass_version;
  logic [Slots-1:0][  LevelWidth-1:0] pass_top;
  logic [Slots-1:0]                   pass_write;
  logic [  LevelWidth-1:0]            pass_write_level;
  logic [ NodeIdWidth-1:0]            pass_write_id;
  logic [EntryIdxWidth-1:0]           pass_write_index;
  logic [Slots-1:0]                   pass_take;
  // Slots that take pass one's path, watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Slots-1:0]                   pass_reuse;
  /* verilator lint_on UNUSEDSIGNAL */

  fx_update_pass_load u_pass_load (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .slot_pass_start           (start_fire),
      .slot_pass_start_slot      (start_slot),
      .slot_pass_start_ctx       (disp_upd_start.op.ctx),
      .slot_pass_ctx             (ctx),
      .slot_pass_take            (pass_take),
      .search_upd_pass_valid     (search_upd_pass_valid),
      .upd_search_pass_read_valid(upd_search_pass_read_valid),
      .upd_search_pass_read_ctx  (upd_search_pass_read_ctx),
      .upd_search_pass_read_level(upd_search_pass_read_level),
      .search_upd_pass_level     (search_upd_pass_level),
      .pass_slot_loading         (pass_loading),
      .pass_slot_usable          (pass_usable),
      .pass_slot_rooted          (pass_rooted),
      .pass_slot_version         (pass_version),
      .pass_slot_top             (pass_top),
      .pass_slot_write           (pass_write),
      .pass_slot_write_level     (pass_write_level),
      .pass_slot_write_id        (pass_write_id),
      .pass_slot_write_index     (pass_write_index)
  );

  // Node writes of the engine, one cycle late, for the slots' path watch
  logic                   write_seen_q;
  logic [NodeIdWidth-1:0] write_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seen_q <= 1'b0;
      write_id_q   <= '0;
    end else begin
      write_seen_q <= upd_cache_write_valid && cache_upd_write_ready;
      if (upd_cache_write_valid && cache_upd_write_ready) begin
        write_id_q <= upd_cache_write.id;
      end
    end
  end

  // Failed node checks per slot
  logic [Slots-1:0][RestartCountWidth-1:0] restarts;

  // Slots
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    fx_update_slot u_slot (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .disp_slot_start              (start_fire && (start_slot == SlotWidth'(s))),
        .disp_upd_start               (disp_upd_start),
        .ports_slot_grant_try         (grant_try[s]),
        .ports_slot_grant_tree        (grant_tree[s]),
        .ports_slot_grant_read        (grant_read[s]),
        .ports_slot_grant_reserve     (grant_reserve[s]),
        .ports_slot_grant_unreserve   (grant_unreserve[s]),
        .ports_slot_grant_limbo       (grant_limbo[s]),
        .ports_slot_grant_limbo_return(grant_limbo_return[s]),
        .ports_slot_grant_count       (grant_count[s]),
        .ports_slot_grant_plain       (grant_plain[s]),
        .ports_slot_grant_token       (grant_token[s]),
        .ports_slot_grant_result      (grant_result[s]),
        .ports_slot_count_busy        (count_busy[s]),
        .ports_slot_tree_data         (tree_data_valid && (tree_data_slot == SlotWidth'(s))),
        .slot_ports_want_try          (want_try[s]),
        .slot_ports_want_tree         (want_tree[s]),
        .slot_ports_want_read         (want_read[s]),
        .slot_ports_want_reserve      (want_reserve[s]),
        .slot_ports_want_unreserve    (want_unreserve[s]),
        .slot_ports_want_limbo        (want_limbo[s]),
        .slot_ports_want_limbo_return (want_limbo_return[s]),
        .slot_ports_want_count        (want_count[s]),
        .slot_ports_want_plain        (want_plain[s]),
        .slot_ports_want_token        (want_token[s]),
        .slot_ports_want_result       (want_result[s]),
        .slot_ports_count_pick        (count_pick[s]),
        .tlatch_slot_grant            (tlatch_grant[s]),
        .tlatch_slot_held             (tlatch_held[s]),
        .slot_tlatch_request_valid    (tlatch_request[s]),
        .slot_tlatch_request_exclusive(tlatch_exclusive[s]),
        .slot_tlatch_request_local    (tlatch_local[s]),
        .slot_tlatch_request_named    (tlatch_named[s]),
        .slot_tlatch_request_parent   (tlatch_parent[s]),
        .slot_tlatch_release          (tlatch_release[s]),
        .slot_tlatch_reask            (tlatch_reask[s]),
        .latch_slot_try_granted       (try_granted),
        .latch_slot_handoff           (handoff_valid && (handoff_slot == SlotWidth'(s))),
        .latch_slot_held              (held[s][0]),
        .cache_slot_tree_height       (cache_upd_tree_read.tree.height),
        .cache_slot_tree_root         (cache_upd_tree_read.tree.root),
        .cache_slot_tree_version      (cache_upd_tree_read.tree.version),
        .cache_slot_tree_busy         (cache_upd_tree_read.tree.busy != '0),
        .visit_slot_valid_s1          (visit_valid_s1 && (visit_slot_s1 == SlotWidth'(s))),
        .visit_slot_outcome_s1        (visit_outcome_s1),
        .visit_slot_ok_s1             (visit_ok_s1),
        .visit_slot_fill_s1           (visit_fill_s1),
        .visit_slot_index_s1          (visit_index_s1),
        .visit_slot_child_s1          (visit_child_s1),
        .visit_slot_sibling_s1        (visit_sibling_s1),
        .visit_slot_has_left_s1       (visit_has_left_s1),
        .cache_slot_wake              (cache_wake_valid && cache_wake.mask[RequesterUpdateBase+s]),
        .cache_slot_wake_error        (cache_wake.error),
        .pass_slot_loading            (pass_loading[s]),
        .pass_slot_usable             (pass_usable[s]),
        .pass_slot_rooted             (pass_rooted[s]),
        .pass_slot_version            (pass_version[s]),
        .pass_slot_top                (pass_top[s]),
        .pass_slot_write              (pass_write[s]),
        .pass_slot_write_level        (pass_write_level),
        .pass_slot_write_id           (pass_write_id),
        .pass_slot_write_index        (pass_write_index),
        .slot_pass_take               (pass_take[s]),
        .slot_pass_reuse              (pass_reuse[s]),
        .edit_slot_accepted           (edit_accepted),
        .edit_slot_presence_bad       (presence_bad),
        .edit_slot_done               (edit_done_valid && (edit_done_slot == SlotWidth'(s))),
        .mod_slot_cmd_valid           (mod_cmd_valid),
        .mod_slot_done                (mod_done_valid && (mod_owner == SlotWidth'(s))),
        .mod_slot_done_cascade        (mod_done_cascade),
        .mod_slot_done_fault          (mod_done_fault),
        .mod_slot_done_count          (mod_done_count),
        .mod_slot_count_early         (mod_early_valid && (mod_owner == SlotWidth'(s))),
        .mod_slot_count_early_mask    (mod_count_early),
        .mod_slot_alloc               (mod_alloc_fire && (mod_owner == SlotWidth'(s))),
        .mod_slot_free                (mod_free_fire && (mod_owner == SlotWidth'(s))),
        .mod_slot_read_error          (mod_read_error && (mod_owner == SlotWidth'(s))),
        .edit_slot_write_seen         (write_seen_q),
        .edit_slot_write_id           (write_id_q),
        .slot_edit_wait               (edit_wait[s]),
        .slot_edit_reread             (edit_reread[s]),
        .slot_edit_remove             (edit_remove[s]),
        .slot_edit_leaf_only          (visit_leaf_only[s]),
        .mem_upd_reserve_ok           (mem_upd_reserve_ok),
        .ports_slot_pool_quiet        (pool_quiet),
        .mem_upd_limbo_reserve_ok     (mem_upd_limbo_reserve_ok),
        .slot_top_free                (free_slot[s]),
        .slot_top_pass                (pass_slot[s]),
        .slot_top_wake_error          (wake_error[s]),
        .slot_top_exclusive           (exclusive_slot[s]),
        .slot_ctx                     (ctx[s]),
        .slot_kind                    (kind[s]),
        .slot_tree                    (tree[s]),
        .slot_key                     (key[s]),
        .slot_value                   (value[s]),
        .slot_old_value               (old_value[s]),
        .slot_no_space                (no_space[s]),
        .slot_height                  (height[s]),
        .slot_level                   (level[s]),
        .slot_work_level              (work_level[s]),
        .slot_next_id                 (next_id[s]),
        .slot_goal                    (goal[s]),
        .slot_target                  (target[s]),
        .slot_node_held               (node_held[s]),
        .slot_limbo_held              (limbo_held[s]),
        .slot_unreserve_part          (unreserve_part[s]),
        .slot_path_id                 (path_id[s]),
        .slot_path_index              (path_index[s]),
        .slot_path_fill               (path_fill[s]),
        .slot_sibling_id              (sibling_id[s]),
        .slot_sibling_left            (sibling_left[s]),
        .slot_count_left              (count_left[s]),
        .slot_restarts                (restarts[s])
    );

    assign leaf_key[s] = latch_key[s][0];
  end

  fx_update_ports u_ports (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .slot_ports_start_fire        (start_fire),
      .slot_ports_start_slot        (start_slot),
      .slot_ports_busy              (busy_slot),
      .ports_slot_older             (older),
      .slot_ports_exclusive         (exclusive_slot),
      .slot_ports_want_try          (want_try),
      .slot_ports_want_tree         (want_tree),
      .slot_ports_want_read         (want_read),
      .slot_ports_want_reserve      (want_reserve),
      .slot_ports_want_unreserve    (want_unreserve),
      .slot_ports_want_limbo        (want_limbo),
      .slot_ports_want_limbo_return (want_limbo_return),
      .slot_ports_want_count        (want_count),
      .slot_ports_want_plain        (want_plain),
      .slot_ports_want_token        (want_token),
      .slot_ports_want_result       (want_result),
      .ports_slot_grant_try         (grant_try),
      .ports_slot_grant_tree        (grant_tree),
      .ports_slot_grant_read        (grant_read),
      .ports_slot_grant_reserve     (grant_reserve),
      .ports_slot_grant_unreserve   (grant_unreserve),
      .ports_slot_grant_limbo       (grant_limbo),
      .ports_slot_grant_limbo_return(grant_limbo_return),
      .mem_upd_pool_quiet           (mem_upd_pool_quiet),
      .ports_slot_pool_quiet        (pool_quiet),
      .ports_slot_grant_count       (grant_count),
      .ports_slot_grant_plain       (grant_plain),
      .ports_slot_grant_token       (grant_token),
      .ports_slot_grant_result      (grant_result),
      .slot_ports_ctx               (ctx),
      .slot_ports_kind              (kind),
      .slot_ports_tree              (tree),
      .slot_ports_key               (key),
      .slot_ports_old_value         (old_value),
      .slot_ports_no_space          (no_space),
      .slot_ports_next_id           (next_id),
      .slot_ports_path_id           (path_id),
      .slot_ports_path_index        (path_index),
      .slot_ports_count_pick        (count_pick),
      .slot_ports_goal              (goal),
      .slot_ports_node_held         (node_held),
      .slot_ports_unreserve_part    (unreserve_part),
      .slot_ports_target            (target),
      .slot_ports_limbo_held        (limbo_held),
      .latch_ports_key              (leaf_key),
      .ports_latch_try_valid        (try_valid),
      .ports_latch_try_slot         (try_slot),
      .ports_latch_try_key          (try_key),
      .ports_latch_release_valid    (release_valid),
      .ports_latch_release_slot     (release_slot),
      .ports_latch_release_key      (release_key),
      .mod_ports_req_valid          (mod_req_valid),
      .mod_ports_req_engine         (mod_req_engine),
      .mod_ports_req_id             (mod_req_id),
      .ports_mod_req_taken          (mod_req_taken),
      .mod_ports_busy               (mod_busy),
      .mod_ports_ending             (mod_ending),
      .ports_mod_token_start        (token_start),
      .ports_mod_token_slot         (token_slot),
      .upd_cache_tree_read_valid    (upd_cache_tree_read_valid),
      .upd_cache_tree_read_tree     (upd_cache_tree_read_tree),
      .ports_slot_tree_data_valid   (tree_data_valid),
      .ports_slot_tree_data_slot    (tree_data_slot),
      .upd_cache_req_valid          (upd_cache_req_valid),
      .upd_cache_req                (upd_cache_req),
      .cache_upd_req_ready          (cache_upd_req_ready),
      .upd_cache_count_add_valid    (upd_cache_count_add_valid),
      .upd_cache_count_add          (upd_cache_count_add),
      .cache_upd_count_add_ready    (cache_upd_count_add_ready),
      .cache_upd_count_add_done     (cache_upd_count_add_done),
      .ports_slot_count_busy        (count_busy),
      .upd_mem_reserve_valid        (upd_mem_reserve_valid),
      .upd_mem_reserve_count        (upd_mem_reserve_count),
      .upd_mem_unreserve_valid      (upd_mem_unreserve_valid),
      .upd_mem_unreserve_count      (upd_mem_unreserve_count),
      .upd_mem_limbo_reserve_valid  (upd_mem_limbo_reserve_valid),
      .upd_mem_limbo_reserve_count  (upd_mem_limbo_reserve_count),
      .upd_mem_limbo_unreserve_valid(upd_mem_limbo_unreserve_valid),
      .upd_mem_limbo_unreserve_count(upd_mem_limbo_unreserve_count),
      .upd_disp_result_valid        (upd_disp_result_valid),
      .upd_disp_result              (upd_disp_result),
      .slot_ports_restarts          (restarts),
      .disp_upd_result_ready        (disp_upd_result_ready),
      .upd_fe_tree_fault            (upd_fe_tree_fault)
  );

  // Tree latches in three modes
  fx_update_tree_latch u_tree_latch (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .slot_tlatch_request_valid    (tlatch_request),
      .slot_tlatch_request_exclusive(tlatch_exclusive),
      .slot_tlatch_request_local    (tlatch_local),
      .slot_tlatch_request_named    (tlatch_named),
      .slot_tlatch_request_tree     (tree),
      .slot_tlatch_request_parent   (tlatch_parent),
      .slot_tlatch_release          (tlatch_release),
      .slot_tlatch_reask            (tlatch_reask),
      .slot_tlatch_older            (older),
      .tlatch_slot_grant            (tlatch_grant),
      .tlatch_slot_held             (tlatch_held),
      .tlatch_slot_exclusive        (tlatch_held_exclusive),
      .tlatch_slot_local            (tlatch_held_local),
      .tlatch_slot_named            (tlatch_held_named),
      .tlatch_slot_tree             (tlatch_tree),
      .tlatch_slot_parent           (tlatch_held_parent)
  );

  // One leaf latch per slot
  fx_update_latch #(
      .Entries      (LeafLatches),
      .LatchKeyWidth(NodeIdWidth)
  ) u_latch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_latch_try_valid    (try_valid),
      .slot_latch_try_slot     (try_slot),
      .slot_latch_try_entry    (1'b0),
      .slot_latch_try_key      (try_key),
      .latch_slot_try_granted  (try_granted),
      .slot_latch_release_valid(release_valid),
      .slot_latch_release_slot (release_slot),
      .slot_latch_release_entry(1'b0),
      .slot_latch_release_key  (release_key),
      .slot_latch_older        (older),
      .latch_slot_handoff_valid(handoff_valid),
      .latch_slot_handoff_slot (handoff_slot),
      .latch_slot_held         (held),
      .latch_slot_key          (latch_key)
  );

  fx_update_visit u_visit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cache_upd_rsp_valid   (cache_upd_rsp_valid),
      .cache_upd_rsp         (cache_upd_rsp),
      .slot_visit_key        (key),
      .slot_visit_tree       (tree),
      .slot_visit_level      (level),
      .visit_slot_valid_s1   (visit_valid_s1),
      .visit_slot_slot_s1    (visit_slot_s1),
      .visit_slot_outcome_s1 (visit_outcome_s1),
      .visit_slot_ok_s1      (visit_ok_s1),
      .visit_slot_fill_s1    (visit_fill_s1),
      .visit_slot_index_s1   (visit_index_s1),
      .visit_slot_child_s1   (visit_child_s1),
      .visit_slot_sibling_s1 (visit_sibling_s1),
      .visit_slot_has_left_s1(visit_has_left_s1)
  );

  fx_update_modify u_modify (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_mod_start             (token_start),
      .slot_mod_slot              (token_slot),
      .slot_mod_kind              (kind[token_slot]),
      .slot_mod_tree              (tree[token_slot]),
      .slot_mod_key               (key[token_slot]),
      .slot_mod_value             (value[token_slot]),
      .slot_mod_height            (height[token_slot]),
      .slot_mod_level             (work_level[token_slot]),
      .slot_mod_path_id           (path_id[token_slot]),
      .slot_mod_path_index        (path_index[token_slot]),
      .slot_mod_path_fill         (path_fill[token_slot]),
      .slot_mod_sibling_id        (sibling_id[token_slot]),
      .slot_mod_sibling_left      (sibling_left[token_slot]),
      .mod_slot_busy              (mod_busy),
      .mod_slot_ending            (mod_ending),
      .mod_slot_owner             (mod_owner),
      .mod_slot_done_valid        (mod_done_valid),
      .mod_slot_done_cascade      (mod_done_cascade),
      .mod_slot_done_fault        (mod_done_fault),
      .mod_slot_done_count        (mod_done_count),
      .mod_slot_count_early_valid (mod_early_valid),
      .mod_slot_count_early       (mod_count_early),
      .mod_slot_alloc_fire        (mod_alloc_fire),
      .mod_slot_free_fire         (mod_free_fire),
      .mod_req_valid              (mod_req_valid),
      .mod_req_engine             (mod_req_engine),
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
      .edit_mod_result_next       (mod_result_next),
      .edit_mod_first_final       (mod_first_final),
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

  // A leaf read under the leaf latch goes to its edit only if the leaf passed its checks
  // and is still safe
  assign edit_go = edit_reread[visit_slot_s1] && visit_ok_s1 && visit_leaf_only[visit_slot_s1] &&
      !presence_bad;

  always_comb begin
    for (int s = 0; s < Slots; s++) expect_found[s] = (kind[s] != UpdateInsert);
  end

  fx_update_edit u_edit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cache_upd_rsp_valid  (cache_upd_rsp_valid),
      .cache_upd_rsp        (cache_upd_rsp),
      .slot_edit_wait       (edit_wait),
      .slot_edit_go         (edit_go),
      .slot_edit_remove     (edit_remove),
      .slot_edit_expect_found(expect_found),
      .slot_edit_tree       (tree),
      .slot_edit_key        (key),
      .slot_edit_value      (value),
      .slot_edit_leaf       (next_id),
      .edit_slot_accepted   (edit_accepted),
      .edit_slot_presence_bad(presence_bad),
      .edit_slot_done_valid (edit_done_valid),
      .edit_slot_done_slot  (edit_done_slot),
      .mod_edit_cmd_valid   (mod_cmd_valid),
      .mod_edit_cmd         (mod_cmd),
      .edit_mod_cmd_ready   (mod_cmd_ready),
      .edit_mod_result_valid(mod_result_valid),
      .edit_mod_result_next (mod_result_next),
      .edit_mod_first_final (mod_first_final),
      .edit_mod_result      (mod_result),
      .mod_edit_result_ready(mod_result_ready),
      .mod_edit_write_valid (mod_write_valid),
      .mod_edit_write       (mod_write),
      .edit_mod_write_ready (mod_write_ready),
      .upd_cache_write_valid(upd_cache_write_valid),
      .upd_cache_write      (upd_cache_write),
      .cache_upd_write_ready(cache_upd_write_ready)
  );

  // Pass mask with each context's tree, and fatal pulse
  always_comb begin
    pass_mask = '0;
    upd_mem_pass_tree = '0;
    for (int s = 0; s < Slots; s++) begin
      if (pass_slot[s]) begin
        pass_mask[ctx[s]] = 1'b1;
        upd_mem_pass_tree[ctx[s]] = tree[s];
      end
    end
  end

  assign upd_mem_pass_active = pass_mask;
  assign upd_mem_free_tree = tree[token_slot];

  logic unused_tree_read;
  assign unused_tree_read = ^{cache_upd_tree_read.path, cache_upd_tree_read.tree.pin,
                              tlatch_held_exclusive, tlatch_held_local, tlatch_held_named,
                              tlatch_tree, tlatch_held_parent, count_left};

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
