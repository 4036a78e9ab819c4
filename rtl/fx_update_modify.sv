// Structural modification of one update slot at a time, level by level up the
// slot's saved path, under the slot's exclusive tree latch. At each level it
// rereads the sibling and parent it needs and then the node, whose response
// goes straight into the datapath with the command, and writes the returned
// images with the tree table change and the frees in the order that
// latch-free readers rely on. A split cascade writes the new right nodes on
// the way up and replays each level's command on the way down to write the
// shrunken left nodes last. Before the first write of a merge cascade it
// checks the sibling of every level that the cascade will reach, so that a
// sibling that fails ends the change with nothing written.
module fx_update_modify
  import fx_pkg::*;
  import fx_update_pkg::*;
#(
    localparam int unsigned SlotWidth = $clog2(NumUpdateSlots),
    localparam int unsigned KindWidth = 2
) (
    input logic clk,
    input logic rst_n,

    // Token slot
    input  logic                                      slot_mod_start,
    input  logic [  SlotWidth-1:0]                    slot_mod_slot,
    input  logic [  KindWidth-1:0]                    slot_mod_kind,
    input  logic [TreeIdWidth-1:0]                    slot_mod_tree,
    input  logic [   KeyWidth-1:0]                    slot_mod_key,
    input  logic [ ValueWidth-1:0]                    slot_mod_value,
    input  logic [HeightWidth-1:0]                    slot_mod_height,
    input  logic [ LevelWidth-1:0]                    slot_mod_level,
    input  logic [  MaxHeight-1:0][  NodeIdWidth-1:0] slot_mod_path_id,
    input  logic [  MaxHeight-1:0][EntryIdxWidth-1:0] slot_mod_path_index,
    input  logic [  MaxHeight-1:0][    FillWidth-1:0] slot_mod_path_fill,
    input  logic [NodeIdWidth-1:0]                    slot_mod_sibling_id,
    input  logic                                      slot_mod_sibling_left,
    output logic                                      mod_slot_busy,
    output logic                                      mod_slot_ending,
    output logic [  SlotWidth-1:0]                    mod_slot_owner,
    output logic                                      mod_slot_done_valid,
    output logic                                      mod_slot_done_cascade,
    output logic                                      mod_slot_done_fault,
    output logic [  MaxHeight-1:0]                    mod_slot_done_count,
    output logic                                      mod_slot_count_early_valid,
    output logic [  MaxHeight-1:0]                    mod_slot_count_early,
    output logic                                      mod_slot_alloc_fire,
    output logic                                      mod_slot_free_fire,

    // Latched reads through the request register
    output logic                           mod_req_valid,
    output logic                           mod_req_engine,
    output logic         [NodeIdWidth-1:0] mod_req_id,
    input  logic                           mod_req_taken,
    input  logic                           cache_upd_rsp_valid,
    input  fx_node_rsp_t                   cache_upd_rsp,
    input  logic                           cache_wake_valid,
    input  fx_wake_t                       cache_wake,

    // Datapath and node writes through the edit unit
    output logic              mod_edit_cmd_valid,
    output fx_update_cmd_t    mod_edit_cmd,
    input  logic              edit_mod_cmd_ready,
    input  logic              edit_mod_result_valid,
    input  logic              edit_mod_result_next,
    input  logic              edit_mod_first_final,
    input  fx_update_result_t edit_mod_result,
    output logic              mod_edit_result_ready,
    output logic              mod_edit_write_valid,
    output fx_node_write_t    mod_edit_write,
    input  logic              edit_mod_write_ready,

    output logic            upd_cache_tree_update_valid,
    output fx_tree_update_t upd_cache_tree_update,

    output logic                   upd_mem_alloc_valid,
    input  logic                   mem_upd_alloc_ready,
    input  logic [NodeIdWidth-1:0] mem_upd_alloc_id,
    output logic                   upd_mem_free_valid,
    output logic [NodeIdWidth-1:0] upd_mem_free_id,
    input  logic                   mem_upd_free_ready,

    output logic mod_read_error
);

  localparam logic [NodeIdWidth-1:0] RequesterBase = NodeIdWidth'(RequesterUpdateBase);

  typedef enum logic [4:0] {
    ModIdle,
    ModPlan,
    ModAlloc,
    ModRead,
    ModResponse,
    ModCheck,
    ModSweepSibling,
    ModWake,
    ModCommand,
    ModResult,
    ModWrite,
    ModFree,
    ModNext,
    ModEnd,
    ModDone,
    ModPairRead,
    ModPairWait,
    ModPairWake,
    ModHalt
  } fx_mod_state_e;

  fx_mod_state_e                                        state_q;
  logic              [  SlotWidth-1:0]                  slot_q;
  logic              [ LevelWidth-1:0]                  level_q;
  logic                                                 down_q;
  logic              [  MaxHeight-1:0]                  written_q;
  logic                                                 change_open_q;
  logic                                                 fault_q;
  logic              [  MaxHeight-1:0][   KeyWidth-1:0] rec_separator_q;
  logic              [  MaxHeight-1:0][ CountWidth-1:0] rec_left_q;
  logic              [  MaxHeight-1:0][ CountWidth-1:0] rec_right_q;
  logic              [  MaxHeight-1:0][NodeIdWidth-1:0] rec_new_q;
  fx_node_header_t                                      node_header_q;
  fx_node_t                                             sibling_image_q;
  fx_node_t                                             parent_image_q;
  logic              [            2:0]                  read_pending_q;
  logic              [            1:0]                  alloc_need_q;
  logic              [NodeIdWidth-1:0]                  new_id_q;
  logic              [NodeIdWidth-1:0]                  root_id_q;
  logic              [            2:0]                  write_step_q;
  logic                                                 write_first_q;
  logic                                                 first_due_q;
  logic                                                 first_done_q;
  logic              [            1:0]                  free_pending_q;
  logic              [            1:0][NodeIdWidth-1:0] free_id_q;

  // Node read issued beside the parent read, and the wakes owed after a pair
  // that did not go through: bit 0 for the slot's requester, bit 1 for the engine's
  logic              [            1:0]                  owed_q;

  // Count-adds owed at the end, kept from the cycle before the done cycle,
  // because the next slot can take the token then
  logic              [  MaxHeight-1:0]                  done_count_q;
  logic              [  MaxHeight-1:0]                  done_count;
  logic                                                 fresh;

  // Sibling sweep of a merge cascade before its first write
  logic                                                 sweep_q;
  logic                                                 swept_q;
  logic              [ LevelWidth-1:0]                  check_level_q;
  logic              [NodeIdWidth-1:0]                  sweep_sibling_id_q;

  // Registered plan of the current step
  fx_update_edit_e                                      plan_edit_q;
  fx_update_step_e                                      plan_step_q;
  fx_update_parent_e                                    plan_parent_q;
  logic                                                 plan_node_root_q;
  logic                                                 plan_parent_root_q;
  logic              [            2:0]                  plan_write_mask_q;
  fx_update_root_e                                      plan_root_q;
  fx_update_after_e                                     plan_after_q;
  logic                                                 plan_structural_q;
  logic                                                 plan_record_q;
  logic                                                 plan_rebalance_q;
  logic              [            2:0]                  plan_reads_q;
  logic              [  MaxHeight-1:0]                  plan_written_q;
  logic                                                 plan_first_early_q;

  // Plan of the next step
  fx_update_plan_t                                      plan;
  logic                                                 plan_load;
  logic              [ LevelWidth-1:0]                  plan_level;
  logic                                                 plan_down;
  logic              [  MaxHeight-1:0]                  plan_written;
  logic              [ LevelWidth-1:0]                  parent_level;

  fx_update_cmd_t                                       dp_cmd;
  logic                                                 dp_cmd_valid;
  logic                                                 dp_cmd_ready;
  logic                                                 dp_result_next;
  logic                                                 dp_first_final;
  logic                                                 dp_cmd_fire;
  fx_update_result_t                                    dp_result;
  logic                                                 dp_result_ready;

  logic                                                 my_response;
  logic                                                 my_wake;
  logic                                                 pair_start;
  logic                                                 pair_state;
  logic                                                 parent_response;
  logic                                                 pair_response;
  logic                                                 pair_hit;
  logic                                                 slot_wake;
  logic                                                 engine_wake;
  logic              [            1:0]                  owed_left;
  logic                                                 pair_error;
  logic              [            1:0]                  read_target;
  logic                                                 node_hit;
  logic                                                 write_is_root;
  logic                                                 write_is_image;
  logic              [            1:0]                  write_position;
  logic              [            1:0]                  image_position;
  logic                                                 image_wanted;
  logic                                                 first_write;
  logic                                                 first_taken;
  logic                                                 first_done;
  logic              [            1:0]                  write_image;
  logic                                                 write_advance;
  logic                                                 merge_step;
  logic                                                 cascade_step;
  logic              [ LevelWidth-1:0]                  check_level;
  logic              [ LevelWidth-1:0]                  check_parent_level;
  logic                                                 check_left;
  logic                                                 sibling_ok;
  logic                                                 cascade_on;
  logic              [NodeIdWidth-1:0]                  parent_sibling_id;
  logic              [            2:0]                  reads_left;
  logic                                                 begin_now;
  logic              [            2:0]                  write_start;
  logic              [            2:0]                  write_next;
  logic                                                 write_finish;
  logic                                                 free_now;

  // Levels
  assign parent_level = level_q + LevelWidth'(1);

  // Step plan, made in the start cycle for the first level. The next slot's
  // start can come in the done cycle of the last one.
  assign fresh = (state_q == ModIdle) || (state_q == ModDone);
  assign plan_load = (state_q == ModPlan) || (fresh && slot_mod_start);
  assign plan_level = fresh ? slot_mod_level : level_q;
  assign plan_down = !fresh && down_q;
  assign plan_written = fresh ? '0 : written_q;

  fx_update_modify_plan u_plan (
      .slot_mod_kind     (slot_mod_kind),
      .slot_mod_height   (slot_mod_height),
      .slot_mod_path_fill(slot_mod_path_fill),
      .level             (plan_level),
      .down              (plan_down),
      .written           (plan_written),
      .plan              (plan)
  );

  // Datapath command
  assign merge_step = plan_rebalance_q && (sibling_image_q.header.fill <= FillWidth'(MinFill));
  assign cascade_step = (plan_after_q == AfterCascade) && merge_step;

  always_comb begin
    dp_cmd.op = '0;
    dp_cmd.op.slot = slot_q;
    dp_cmd.op.edit = plan_edit_q;
    dp_cmd.op.step = plan_step_q;
    dp_cmd.op.parent_mode = plan_parent_q;
    dp_cmd.op.node_root = plan_node_root_q;
    dp_cmd.op.parent_root = plan_parent_root_q;
    dp_cmd.op.tree = slot_mod_tree;
    dp_cmd.op.key = slot_mod_key;
    dp_cmd.op.value = slot_mod_value;
    dp_cmd.op.node_id = slot_mod_path_id[level_q];
    dp_cmd.op.parent_id = slot_mod_path_id[parent_level];
    dp_cmd.op.sibling_id = slot_mod_sibling_id;
    dp_cmd.op.parent_index = slot_mod_path_index[parent_level];
    dp_cmd.op.new_id = down_q ? rec_new_q[level_q] : new_id_q;
    dp_cmd.op.root_id = root_id_q;
    if (level_q != '0) begin
      dp_cmd.op.index = slot_mod_path_index[level_q];
      dp_cmd.op.index_count = rec_left_q[level_q-LevelWidth'(1)];
      dp_cmd.op.child_key = rec_separator_q[level_q-LevelWidth'(1)];
      dp_cmd.op.child_id = rec_new_q[level_q-LevelWidth'(1)];
      dp_cmd.op.child_count = rec_right_q[level_q-LevelWidth'(1)];
    end
    if (plan_rebalance_q) begin
      if (merge_step) dp_cmd.op.step = slot_mod_sibling_left ? StepMergeLeft : StepMergeRight;
      else dp_cmd.op.step = slot_mod_sibling_left ? StepBorrowLeft : StepBorrowRight;
    end
    if (plan_step_q == StepNewLeaf) dp_cmd.op.node_id = NodeNone;
    // Node entries are used in the command cycle only, which is the cycle of the node's response
    dp_cmd.node = '0;
    if (plan_reads_q[0]) begin
      dp_cmd.node.entries = cache_upd_rsp.node.entries;
      dp_cmd.node.header  = ((state_q == ModResponse) || (state_q == ModPairWait)) ?
          cache_upd_rsp.node.header : node_header_q;
    end
    dp_cmd.sibling = plan_reads_q[1] ? sibling_image_q : '0;
    dp_cmd.parent  = plan_reads_q[2] ? parent_image_q : '0;
  end

  assign dp_cmd_valid = (state_q == ModCommand) || node_hit || pair_hit;

  assign mod_edit_cmd_valid = dp_cmd_valid;
  assign mod_edit_cmd = dp_cmd;
  assign dp_cmd_ready = edit_mod_cmd_ready;
  assign dp_result_next = edit_mod_result_next;
  assign dp_first_final = edit_mod_first_final;
  assign dp_cmd_fire = dp_cmd_valid && dp_cmd_ready;
  assign dp_result = edit_mod_result;
  assign mod_edit_result_ready = dp_result_ready;

  // Reads
  always_comb begin
    // The parent comes first, because a sweep takes the sibling's id from it, and the node
    // comes last, so its response can go straight into the datapath
    read_target = 2'd0;
    if (read_pending_q[2]) read_target = 2'd2;
    else if (read_pending_q[1]) read_target = 2'd1;
    else read_target = 2'd0;
  end

  assign reads_left = read_pending_q & ~(3'b001 << read_target);

  assign mod_req_valid = (state_q == ModRead) || (state_q == ModPairRead);
  assign mod_req_engine = (state_q == ModPairRead);
  always_comb begin
    unique case ((state_q == ModPairRead) ? 2'd0 : read_target)
      2'd0: mod_req_id = slot_mod_path_id[level_q];
      2'd1: mod_req_id = sweep_q ? sweep_sibling_id_q : slot_mod_sibling_id;
      default: mod_req_id = slot_mod_path_id[check_parent_level];
    endcase
  end

  // Pair of a parent and a node read. The node read goes out right behind the
  // parent read under the engine's own requester, because the node cache parks
  // at most one read of a requester. Responses come back in request order, so
  // the node's answer finds the parent in its register when both hit. If either
  // does not hit, the engine waits for every wake the pair is owed and reads
  // what is left one at a time.
  assign pair_start = (state_q == ModRead) && mod_req_taken && (read_target == 2'd2) &&
      (read_pending_q == 3'b101) && !sweep_q;
  assign pair_state = (state_q == ModPairRead) || (state_q == ModPairWait);
  assign parent_response = cache_upd_rsp_valid && pair_state &&
      (cache_upd_rsp.requester == RequesterWidth'(RequesterBase) + RequesterWidth'(slot_q));
  assign pair_response = cache_upd_rsp_valid && (state_q == ModPairWait) &&
      (cache_upd_rsp.requester == RequesterWidth'(RequesterModify));
  assign pair_hit = pair_response && (cache_upd_rsp.outcome == RspHit) && !read_pending_q[2] &&
      (alloc_need_q == '0);

  assign slot_wake = cache_wake_valid && cache_wake.mask[RequesterUpdateBase+int'(slot_q)];
  assign engine_wake = cache_wake_valid && cache_wake.mask[RequesterModify];
  assign owed_left = owed_q & ~{engine_wake, slot_wake};
  assign pair_error = cache_wake.error && ((owed_q[0] && slot_wake) || (owed_q[1] && engine_wake));

  assign my_response = cache_upd_rsp_valid && (state_q == ModResponse) &&
      (cache_upd_rsp.requester == RequesterWidth'(RequesterBase) + RequesterWidth'(slot_q));
  assign my_wake = cache_wake_valid && (state_q == ModWake) &&
      cache_wake.mask[RequesterUpdateBase+int'(slot_q)];
  // Sibling check, from the registered images in a cycle of its own before the node read.
  // A sweep checks the levels above the first, one by one, with the sibling's id taken from
  // the parent image.
  assign check_level = sweep_q ? check_level_q : level_q;
  assign check_parent_level = check_level + LevelWidth'(1);
  assign check_left = sweep_q ? (slot_mod_path_index[check_parent_level] != '0) :
      slot_mod_sibling_left;

  fx_update_modify_check u_check (
      .tree             (slot_mod_tree),
      .height           (slot_mod_height),
      .level            (check_level),
      .path_index       (slot_mod_path_index),
      .path_fill        (slot_mod_path_fill),
      .sibling_left     (check_left),
      .sibling          (sibling_image_q.header),
      .parent_entries   (parent_image_q.entries),
      .sibling_ok       (sibling_ok),
      .cascade_on       (cascade_on),
      .parent_sibling_id(parent_sibling_id)
  );

  assign mod_read_error = (my_wake && cache_wake.error) || pair_error;
  // The node goes into the datapath only once the new ids are in, and an answer that comes
  // before them is read again
  assign node_hit = my_response && (cache_upd_rsp.outcome == RspHit) && (read_target == 2'd0) &&
      (alloc_need_q == '0);

  // Write sequence: even steps place a tree table change, odd steps an image
  assign write_position = write_step_q[2:1];
  assign write_is_root = (state_q == ModWrite) && !write_step_q[0] && (write_step_q != 3'd7);
  // Step 7 is the last odd step and has no image. It reads image 2 rather than
  // past the end, so that no write there can depend on an undefined bit.
  assign write_is_image = (state_q == ModWrite) && write_step_q[0] && (write_step_q != 3'd7);
  assign image_position = (write_position == 2'd3) ? 2'd2 : write_position;

  assign image_wanted = write_is_image && plan_write_mask_q[image_position] &&
      dp_result.images[image_position].write;

  // The new right leaf of a split needs no sum, so it is written while the datapath forms
  // the counts, and the cache is ready again for the parent when the result arrives
  assign first_write = (state_q == ModResult) && first_due_q && dp_first_final;
  assign first_taken = first_write && edit_mod_write_ready;
  assign first_done = first_done_q || first_taken;

  assign write_image = first_write ? 2'(ImageFirst) : image_position;
  assign mod_edit_write_valid = image_wanted || first_write;
  assign mod_edit_write.id = dp_result.images[write_image].id;
  assign mod_edit_write.node = dp_result.images[write_image].node;
  assign write_advance = (state_q == ModWrite) && (write_step_q != 3'd7) &&
      (!image_wanted || edit_mod_write_ready);

  // A step without a table change skips the even positions, which hold nothing, and one
  // whose first image is out starts at the parent
  assign write_start = (plan_root_q != RootNone) ? 3'd0 : first_done ? 3'd3 : 3'd1;
  assign write_next = write_step_q + ((plan_root_q == RootNone) ? 3'd2 : 3'd1);

  // The step ends with its last write, so the datapath is free from the next cycle
  assign write_finish = write_advance && (write_next == 3'd7);

  // The change opens one cycle before its first write: with the command when the first
  // image goes early, otherwise in the cycle before the result arrives
  assign begin_now = plan_structural_q && !change_open_q &&
      ((dp_cmd_fire && plan_first_early_q) || ((state_q == ModResult) && dp_result_next));

  assign free_now = (plan_rebalance_q && merge_step) ||
      (plan_root_q == RootCollapse && dp_result.root_collapse) ||
      (plan_root_q == RootEmpty && dp_result.root_empty);
  assign dp_result_ready = write_finish;

  // Tree table changes
  fx_update_modify_tree u_tree (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .begin_change               (begin_now),
      .end_change                 ((state_q == ModEnd) && change_open_q),
      .root_slot                  (write_is_root),
      .position                   (write_position),
      .plan_root                  (plan_root_q),
      .root_collapse              (dp_result.root_collapse),
      .root_empty                 (dp_result.root_empty),
      .root_child                 (dp_result.root_child),
      .tree                       (slot_mod_tree),
      .height                     (slot_mod_height),
      .root_id                    (root_id_q),
      .new_id                     (new_id_q),
      .upd_cache_tree_update_valid(upd_cache_tree_update_valid),
      .upd_cache_tree_update      (upd_cache_tree_update)
  );

  // Allocation and frees
  // New ids are taken beside the reads. None is taken while a read waits for its wake, so
  // that no node is taken in the cycle of a read error.
  assign upd_mem_alloc_valid = (alloc_need_q != '0) &&
      ((state_q == ModAlloc) || (state_q == ModRead) || (state_q == ModResponse) ||
       (pair_state && (owed_q == '0)));
  assign mod_slot_alloc_fire = upd_mem_alloc_valid && mem_upd_alloc_ready;
  assign upd_mem_free_valid = (state_q == ModFree) && (free_pending_q != '0);
  assign upd_mem_free_id = free_pending_q[0] ? free_id_q[0] : free_id_q[1];
  assign mod_slot_free_fire = upd_mem_free_valid && mem_upd_free_ready;

  // Count-adds owed at the end
  fx_update_modify_release u_release (
      .cascade            (cascade_step),
      .written            (written_q),
      .kind               (slot_mod_kind),
      .height             (slot_mod_height),
      .mod_slot_done_count(done_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= '0;
    end else if (state_q != ModDone) begin
      done_count_q <= done_count;
    end
  end

  assign mod_slot_done_count = done_count_q;

  // An insert's last level has read everything by its first write, so the
  // count-adds above the change can go out while the images are written
  fx_update_modify_release u_early (
      .cascade            (1'b0),
      .written            (down_q ? written_q : plan_written_q),
      .kind               (slot_mod_kind),
      .height             (slot_mod_height),
      .mod_slot_done_count(mod_slot_count_early)
  );

  assign mod_slot_count_early_valid = (state_q == ModWrite) && write_first_q &&
      (plan_after_q == AfterFinish) && (slot_mod_kind == KindWidth'(UpdateInsert));

  assign mod_slot_done_valid = (state_q == ModDone);
  assign mod_slot_done_cascade = cascade_step && !fault_q;
  assign mod_slot_done_fault = fault_q;
  assign mod_slot_busy = (state_q != ModIdle);
  assign mod_slot_ending = (state_q == ModEnd);
  assign mod_slot_owner = slot_q;

  // The writes start on the announcement of the result, so its valid is not used here
  logic unused_result;
  assign unused_result = ^{edit_mod_result_valid, dp_result.slot, dp_result.found,
                            dp_result.found_value};

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ModIdle;
      slot_q <= '0;
      level_q <= '0;
      down_q <= 1'b0;
      written_q <= '0;
      change_open_q <= 1'b0;
      fault_q <= 1'b0;
      read_pending_q <= '0;
      alloc_need_q <= '0;
      new_id_q <= '0;
      root_id_q <= '0;
      write_step_q <= '0;
      write_first_q <= 1'b0;
      first_due_q <= 1'b0;
      first_done_q <= 1'b0;
      free_pending_q <= '0;
      free_id_q <= '0;
      owed_q <= '0;
      sweep_q <= 1'b0;
      swept_q <= 1'b0;
      check_level_q <= '0;
      sweep_sibling_id_q <= '0;
      plan_edit_q <= EditNone;
      plan_step_q <= StepNone;
      plan_parent_q <= ParentNone;
      plan_node_root_q <= 1'b0;
      plan_parent_root_q <= 1'b0;
      plan_write_mask_q <= '0;
      plan_root_q <= RootNone;
      plan_after_q <= AfterFinish;
      plan_structural_q <= 1'b0;
      plan_record_q <= 1'b0;
      plan_rebalance_q <= 1'b0;
      plan_reads_q <= '0;
      plan_written_q <= '0;
      plan_first_early_q <= 1'b0;
    end else begin
      // New ids, beside the reads
      if (mod_slot_alloc_fire) begin
        if (alloc_need_q == 2'd2) root_id_q <= mem_upd_alloc_id;
        else new_id_q <= mem_upd_alloc_id;
        alloc_need_q <= alloc_need_q - 2'd1;
      end

      // Early first image
      if (dp_cmd_fire) begin
        first_due_q  <= plan_first_early_q;
        first_done_q <= 1'b0;
      end else if (first_taken) begin
        first_due_q  <= 1'b0;
        first_done_q <= 1'b1;
      end

      if (begin_now) change_open_q <= 1'b1;

      unique case (state_q)
        ModIdle, ModDone: begin
          if (state_q == ModDone) state_q <= ModIdle;
          if (slot_mod_start) begin
            slot_q <= slot_mod_slot;
            level_q <= slot_mod_level;
            down_q <= 1'b0;
            written_q <= '0;
            change_open_q <= 1'b0;
            fault_q <= 1'b0;
            sweep_q <= 1'b0;
            swept_q <= 1'b0;
          end
        end

        // The plan registers load below, in this cycle and in the start cycle
        ModPlan: begin
        end

        ModAlloc: begin
          if (mod_slot_alloc_fire && (alloc_need_q == 2'd1)) state_q <= ModCommand;
        end

        ModRead: begin
          if (pair_start) state_q <= ModPairRead;
          else if (mod_req_taken) state_q <= ModResponse;
        end

        ModPairRead: begin
          if (pair_error) state_q <= ModHalt;
          else if (mod_req_taken) state_q <= ModPairWait;
        end

        ModPairWait: begin
          if (pair_error) begin
            state_q <= ModHalt;
          end else if (pair_response) begin
            if (pair_hit && dp_cmd_ready) begin
              read_pending_q[0] <= 1'b0;
              state_q <= ModResult;
            end else if (owed_q[0] || (cache_upd_rsp.outcome == RspParked)) begin
              state_q <= ModPairWake;
            end else begin
              state_q <= ModRead;
            end
          end
        end

        ModPairWake: begin
          if (pair_error) state_q <= ModHalt;
          else if (owed_left == '0) state_q <= ModRead;
        end

        // Nothing is written yet, so a failed check ends the change as one failed check of
        // the slot. A cascade checks the sibling of each level it will reach before it reads
        // the first level's images again.
        ModCheck: begin
          if (!sibling_ok) begin
            fault_q <= 1'b1;
            sweep_q <= 1'b0;
            state_q <= ModDone;
          end else if (cascade_on) begin
            sweep_q <= 1'b1;
            check_level_q <= check_parent_level;
            read_pending_q <= 3'b110;
            state_q <= ModRead;
          end else if (sweep_q) begin
            sweep_q <= 1'b0;
            swept_q <= 1'b1;
            read_pending_q <= 3'b111;
            state_q <= ModRead;
          end else begin
            state_q <= ModRead;
          end
        end

        ModSweepSibling: begin
          sweep_sibling_id_q <= parent_sibling_id;
          state_q <= ModRead;
        end

        ModResponse: begin
          if (my_response) begin
            unique case (cache_upd_rsp.outcome)
              RspHit: begin
                read_pending_q[read_target] <= 1'b0;
                if (node_hit && dp_cmd_ready) begin
                  state_q <= ModResult;
                end else if (read_target == 2'd0) begin
                  // The datapath is idle while the engine reads, so this read again is a guard
                  read_pending_q[read_target] <= 1'b1;
                  state_q <= ModRead;
                end else if (sweep_q) begin
                  state_q <= (read_target == 2'd2) ? ModSweepSibling : ModCheck;
                end else if (reads_left == 3'b001 && plan_rebalance_q && level_q == '0 &&
                             !swept_q) begin
                  state_q <= ModCheck;
                end else begin
                  state_q <= (reads_left != '0) ? ModRead : ModCommand;
                end
              end
              RspParked: state_q <= ModWake;
              default:   state_q <= ModRead;
            endcase
          end
        end

        ModWake: begin
          if (my_wake) state_q <= cache_wake.error ? ModHalt : ModRead;
        end

        ModCommand: begin
          if (dp_cmd_ready) state_q <= ModResult;
        end

        // The writes start in the cycle the result arrives
        ModResult: begin
          if (dp_result_next) begin
            write_step_q  <= write_start;
            write_first_q <= 1'b1;
            state_q <= ModWrite;
          end
        end

        ModWrite: begin
          write_first_q <= 1'b0;
          if (write_advance) write_step_q <= write_next;
          if (write_finish) begin
            free_pending_q <= '0;
            free_id_q[0]   <= dp_result.images[ImageLast].id;
            free_id_q[1]   <= dp_result.images[ImageParent].id;
            if (plan_rebalance_q && merge_step) free_pending_q[0] <= 1'b1;
            if (plan_root_q == RootCollapse && dp_result.root_collapse) free_pending_q[1] <= 1'b1;
            if (plan_root_q == RootEmpty && dp_result.root_empty) begin
              free_pending_q[0] <= 1'b1;
              free_id_q[0] <= dp_result.images[ImageFirst].id;
            end
            if (!down_q) written_q <= plan_written_q;
            if (free_now) begin
              state_q <= ModFree;
            end else begin
              // Nothing to free, so the next step follows at once
              unique case (plan_after_q)
                AfterUp: begin
                  level_q <= level_q + LevelWidth'(1);
                  state_q <= ModPlan;
                end
                AfterDown: begin
                  level_q <= level_q - LevelWidth'(1);
                  down_q  <= 1'b1;
                  state_q <= ModPlan;
                end
                default: state_q <= ModEnd;
              endcase
            end
          end
        end

        ModFree: begin
          if (free_pending_q == '0) begin
            state_q <= ModNext;
          end else if (mem_upd_free_ready) begin
            if (free_pending_q[0]) free_pending_q[0] <= 1'b0;
            else free_pending_q[1] <= 1'b0;
          end
        end

        ModNext: begin
          unique case (plan_after_q)
            AfterUp: begin
              level_q <= level_q + LevelWidth'(1);
              state_q <= ModPlan;
            end
            AfterDown: begin
              level_q <= level_q - LevelWidth'(1);
              down_q  <= 1'b1;
              state_q <= ModPlan;
            end
            default: state_q <= ModEnd;
          endcase
        end

        ModEnd: begin
          change_open_q <= 1'b0;
          state_q <= ModDone;
        end

        default: begin
          state_q <= ModHalt;
        end
      endcase

      // Parent answer of a pair, and the wakes a pair is owed
      if (parent_response && (cache_upd_rsp.outcome == RspHit)) read_pending_q[2] <= 1'b0;
      owed_q <= owed_left | {pair_response && (cache_upd_rsp.outcome == RspParked),
                             parent_response && (cache_upd_rsp.outcome == RspParked)};

      if (plan_load) begin
        plan_edit_q <= plan.edit;
        plan_step_q <= plan.step;
        plan_parent_q <= plan.parent;
        plan_node_root_q <= plan.node_root;
        plan_parent_root_q <= plan.parent_root;
        plan_write_mask_q <= plan.write_mask;
        plan_root_q <= plan.root;
        plan_after_q <= plan.after;
        plan_structural_q <= plan.structural;
        plan_record_q <= plan.record;
        plan_rebalance_q <= plan.rebalance;
        plan_written_q <= plan.written;
        plan_first_early_q <= (plan.step == StepSplit) && (plan_level == '0) &&
            (plan.root == RootNone) && plan.write_mask[ImageFirst];
        read_pending_q <= plan.reads;
        plan_reads_q <= plan.reads;
        alloc_need_q <= plan.allocs;
        if (plan.reads != '0) state_q <= ModRead;
        else if (plan.allocs != '0) state_q <= ModAlloc;
        else state_q <= ModCommand;
      end
    end
  end

  // Images are data, loaded before every use
  always_ff @(posedge clk) begin
    if (my_response && cache_upd_rsp.outcome == RspHit) begin
      unique case (read_target)
        2'd0: node_header_q <= cache_upd_rsp.node.header;
        2'd1: sibling_image_q <= cache_upd_rsp.node;
        default: parent_image_q <= cache_upd_rsp.node;
      endcase
    end
    if (parent_response && cache_upd_rsp.outcome == RspHit) parent_image_q <= cache_upd_rsp.node;
    if (pair_response && cache_upd_rsp.outcome == RspHit) node_header_q <= cache_upd_rsp.node.header;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_separator_q <= '0;
      rec_left_q <= '0;
      rec_right_q <= '0;
      rec_new_q <= '0;
    end else if (write_finish && plan_record_q) begin
      rec_separator_q[level_q] <= dp_result.separator;
      rec_left_q[level_q] <= dp_result.left_count;
      rec_right_q[level_q] <= dp_result.right_count;
      rec_new_q[level_q] <= new_id_q;
    end
  end

endmodule
