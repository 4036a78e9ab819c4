// Shared ports of the update slots. Each port goes to the oldest slot that
// wants it, by an age matrix written when a slot starts, and node reads go to
// local and exclusive tree latch holders first. The ports with a ready (node
// requests, count-adds, results) go through registers, so a request never
// changes while it waits, and so do the leaf latch tries and releases. A
// count-add stays charged to its slot until the node cache reports it applied.
module fx_update_ports
  import fx_pkg::*;
  import fx_update_pkg::*;
#(
    localparam int unsigned Slots = NumUpdateSlots,
    localparam int unsigned SlotWidth = $clog2(NumUpdateSlots)
) (
    input logic clk,
    input logic rst_n,

    // Slot start and age
    input  logic                            slot_ports_start_fire,
    input  logic [SlotWidth-1:0]            slot_ports_start_slot,
    input  logic [    Slots-1:0]            slot_ports_busy,
    output logic [    Slots-1:0][Slots-1:0] ports_slot_older,
    input  logic [    Slots-1:0]            slot_ports_exclusive,

    // Wants and grants
    input  logic [Slots-1:0] slot_ports_want_try,
    input  logic [Slots-1:0] slot_ports_want_tree,
    input  logic [Slots-1:0] slot_ports_want_read,
    input  logic [Slots-1:0] slot_ports_want_reserve,
    input  logic [Slots-1:0] slot_ports_want_unreserve,
    input  logic [Slots-1:0] slot_ports_want_limbo,
    input  logic [Slots-1:0] slot_ports_want_limbo_return,
    input  logic [Slots-1:0] slot_ports_want_count,
    input  logic [Slots-1:0] slot_ports_want_plain,
    input  logic [Slots-1:0] slot_ports_want_token,
    input  logic [Slots-1:0] slot_ports_want_result,
    output logic [Slots-1:0] ports_slot_grant_try,
    output logic [Slots-1:0] ports_slot_grant_tree,
    output logic [Slots-1:0] ports_slot_grant_read,
    output logic [Slots-1:0] ports_slot_grant_reserve,
    output logic [Slots-1:0] ports_slot_grant_unreserve,
    output logic [Slots-1:0] ports_slot_grant_limbo,
    output logic [Slots-1:0] ports_slot_grant_limbo_return,
    input  logic             mem_upd_pool_quiet,
    output logic             ports_slot_pool_quiet,
    output logic [Slots-1:0] ports_slot_grant_count,
    output logic [Slots-1:0] ports_slot_grant_plain,
    output logic [Slots-1:0] ports_slot_grant_token,
    output logic [Slots-1:0] ports_slot_grant_result,

    // Slot fields the ports carry
    input logic [Slots-1:0][     CtxIdWidth-1:0]                    slot_ports_ctx,
    input logic [Slots-1:0][UpdateKindWidth-1:0]                    slot_ports_kind,
    input logic [Slots-1:0][    TreeIdWidth-1:0]                    slot_ports_tree,
    input logic [Slots-1:0][       KeyWidth-1:0]                    slot_ports_key,
    input logic [Slots-1:0][     ValueWidth-1:0]                    slot_ports_old_value,
    input logic [Slots-1:0]                                         slot_ports_no_space,
    input logic [Slots-1:0][    NodeIdWidth-1:0]                    slot_ports_next_id,
    input logic [Slots-1:0][      MaxHeight-1:0][  NodeIdWidth-1:0] slot_ports_path_id,
    input logic [Slots-1:0][      MaxHeight-1:0][EntryIdxWidth-1:0] slot_ports_path_index,
    input logic [Slots-1:0][     LevelWidth-1:0]                    slot_ports_count_pick,
    input logic [Slots-1:0][    HeightWidth-1:0]                    slot_ports_goal,
    input logic [Slots-1:0][    HeightWidth-1:0]                    slot_ports_node_held,
    input logic [Slots-1:0]                                         slot_ports_unreserve_part,
    input logic [Slots-1:0][    HeightWidth-1:0]                    slot_ports_target,
    input logic [Slots-1:0][    HeightWidth-1:0]                    slot_ports_limbo_held,

    // Leaf latch tries and releases
    input logic [Slots-1:0][NodeIdWidth-1:0] latch_ports_key,
    output logic ports_latch_try_valid,
    output logic [SlotWidth-1:0] ports_latch_try_slot,
    output logic [NodeIdWidth-1:0] ports_latch_try_key,
    output logic ports_latch_release_valid,
    output logic [SlotWidth-1:0] ports_latch_release_slot,
    output logic [NodeIdWidth-1:0] ports_latch_release_key,

    // Structural engine reads
    input  logic                   mod_ports_req_valid,
    input  logic                   mod_ports_req_engine,
    input  logic [NodeIdWidth-1:0] mod_ports_req_id,
    output logic                   ports_mod_req_taken,
    input  logic                   mod_ports_busy,
    input  logic                   mod_ports_ending,
    output logic                   ports_mod_token_start,
    output logic [  SlotWidth-1:0] ports_mod_token_slot,

    // Tree table reads
    output logic                   upd_cache_tree_read_valid,
    output logic [TreeIdWidth-1:0] upd_cache_tree_read_tree,
    output logic                   ports_slot_tree_data_valid,
    output logic [  SlotWidth-1:0] ports_slot_tree_data_slot,

    // Node requests
    output logic         upd_cache_req_valid,
    output fx_node_req_t upd_cache_req,
    input  logic         cache_upd_req_ready,

    // Count-adds
    output logic                      upd_cache_count_add_valid,
    output fx_count_add_t             upd_cache_count_add,
    input  logic                      cache_upd_count_add_ready,
    input  logic                      cache_upd_count_add_done,
    output logic          [Slots-1:0] ports_slot_count_busy,

    // Reservations
    output logic                   upd_mem_reserve_valid,
    output logic [NodeIdWidth-1:0] upd_mem_reserve_count,
    output logic                   upd_mem_unreserve_valid,
    output logic [NodeIdWidth-1:0] upd_mem_unreserve_count,
    output logic                   upd_mem_limbo_reserve_valid,
    output logic [            6:0] upd_mem_limbo_reserve_count,
    output logic                   upd_mem_limbo_unreserve_valid,
    output logic [            6:0] upd_mem_limbo_unreserve_count,

    // Results
    input  logic       [Slots-1:0][RestartCountWidth-1:0] slot_ports_restarts,
    output logic                                          upd_disp_result_valid,
    output fx_result_t                                    upd_disp_result,
    input  logic                                          disp_upd_result_ready,
    output logic                                          upd_fe_tree_fault
);

  logic          [        Slots-1:0][    Slots-1:0] older_q;
  logic                                             req_valid_q;
  logic                                             req_port_valid_q;
  fx_node_req_t                                     req_q;
  logic                                             count_valid_q;
  logic          [    SlotWidth-1:0]                count_slot_q;
  fx_count_add_t                                    count_add_q;
  logic                                             count_held_q;
  logic          [    SlotWidth-1:0]                count_held_slot_q;
  logic                                             result_valid_q;
  fx_result_t                                       result_q;
  logic                                             tree_fault_q;
  logic          [              1:0]                tree_pipe_valid_q;
  logic          [              1:0][SlotWidth-1:0] tree_pipe_slot_q;
  logic                                             token_start_q;
  logic          [    SlotWidth-1:0]                token_slot_q;
  logic                                             reserve_valid_q;
  logic          [    SlotWidth-1:0]                reserve_slot_q;
  logic          [  NodeIdWidth-1:0]                reserve_count_q;
  logic                                             reserve_answer_q;
  logic          [    SlotWidth-1:0]                reserve_answer_slot_q;
  logic                                             pool_quiet_q;
  logic                                             unreserve_valid_q;
  logic          [  NodeIdWidth-1:0]                unreserve_count_q;
  logic                                             limbo_valid_q;
  logic          [    SlotWidth-1:0]                limbo_slot_q;
  logic          [              6:0]                limbo_count_q;
  logic                                             limbo_answer_q;
  logic          [    SlotWidth-1:0]                limbo_answer_slot_q;

  logic                                             req_load;
  logic                                             count_accept;
  logic                                             count_load;
  logic                                             result_load;
  logic          [    SlotWidth-1:0]                tree_slot;
  logic          [    SlotWidth-1:0]                read_slot;
  logic          [    SlotWidth-1:0]                count_slot;
  logic          [   LevelWidth-1:0]                count_level;
  logic          [        Slots-1:0]                read_exclusive;
  logic          [        Slots-1:0]                read_pick;
  logic          [        Slots-1:0]                reserve_asked;
  logic          [        Slots-1:0]                reserve_answered;
  logic          [        Slots-1:0]                reserve_pick;
  logic          [        Slots-1:0]                limbo_asked;
  logic          [        Slots-1:0]                limbo_answered;
  logic          [        Slots-1:0]                limbo_pick;
  logic          [    SlotWidth-1:0]                reserve_slot;
  logic          [    SlotWidth-1:0]                unreserve_slot;
  logic          [    SlotWidth-1:0]                limbo_slot;
  logic          [    SlotWidth-1:0]                limbo_return_slot;
  logic          [    SlotWidth-1:0]                result_slot;
  logic                                             result_fault;
  logic                                             result_failed;
  logic          [        Slots-1:0]                try_asked;
  logic          [        Slots-1:0]                try_pick;
  logic          [    SlotWidth-1:0]                try_slot;
  logic                                             try_valid_q;
  logic          [    SlotWidth-1:0]                try_slot_q;
  logic          [  NodeIdWidth-1:0]                try_key_q;
  logic          [    SlotWidth-1:0]                plain_slot;
  logic                                             release_valid_q;
  logic          [    SlotWidth-1:0]                release_slot_q;
  logic          [  NodeIdWidth-1:0]                release_key_q;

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

  // Slot age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (slot_ports_start_fire) begin
      for (int s = 0; s < Slots; s++) begin
        older_q[slot_ports_start_slot][s] <= 1'b0;
        older_q[s][slot_ports_start_slot] <= slot_ports_busy[s];
      end
    end
  end

  assign ports_slot_older = older_q;

  // Arbitration
  assign count_accept = count_valid_q && cache_upd_count_add_ready;
  assign count_load = !count_valid_q || count_accept;
  assign req_load = !req_valid_q || cache_upd_req_ready;
  assign result_load = !result_valid_q || disp_upd_result_ready;
  assign ports_mod_req_taken = req_load && mod_ports_req_valid;

  assign try_asked = try_valid_q ? (Slots'(1) << try_slot_q) : '0;
  assign try_pick = fx_oldest(slot_ports_want_try & ~try_asked, older_q);
  assign ports_slot_grant_try = try_asked;
  assign ports_slot_grant_tree = fx_oldest(slot_ports_want_tree, older_q);
  // Local and exclusive holders read first, so a structural change never queues behind edits
  assign read_exclusive = slot_ports_want_read & slot_ports_exclusive;
  // The pick does not wait for the port's ready, which only enables the register
  assign read_pick = fx_oldest((read_exclusive != '0) ? read_exclusive : slot_ports_want_read,
                               older_q);
  assign ports_slot_grant_read = (req_load && !mod_ports_req_valid) ? read_pick : '0;
  assign reserve_asked = reserve_valid_q ? (Slots'(1) << reserve_slot_q) : '0;
  assign reserve_answered = reserve_answer_q ? (Slots'(1) << reserve_answer_slot_q) : '0;
  assign reserve_pick = fx_oldest(
      slot_ports_want_reserve & ~reserve_asked & ~reserve_answered, older_q
  );
  assign ports_slot_grant_reserve = reserve_answered;
  assign ports_slot_grant_unreserve = fx_oldest(slot_ports_want_unreserve, older_q);
  assign limbo_asked = limbo_valid_q ? (Slots'(1) << limbo_slot_q) : '0;
  assign limbo_answered = limbo_answer_q ? (Slots'(1) << limbo_answer_slot_q) : '0;
  assign limbo_pick = fx_oldest(slot_ports_want_limbo & ~limbo_asked & ~limbo_answered, older_q);
  assign ports_slot_grant_limbo = limbo_answered;
  assign ports_slot_grant_limbo_return = fx_oldest(slot_ports_want_limbo_return, older_q);
  assign ports_slot_grant_count = count_load ? fx_oldest(slot_ports_want_count, older_q) : '0;
  assign ports_slot_grant_plain = fx_oldest(slot_ports_want_plain, older_q);
  // The token moves on in the end cycle of a change, so the next slot starts in its done cycle
  assign ports_slot_grant_token = ((!mod_ports_busy || mod_ports_ending) && !token_start_q) ? fx_oldest(
      slot_ports_want_token, older_q
  ) : '0;
  assign ports_slot_grant_result = result_load ? fx_oldest(slot_ports_want_result, older_q) : '0;

  assign tree_slot = fx_slot_of(ports_slot_grant_tree);
  assign read_slot = fx_slot_of(read_pick);
  assign count_slot = fx_slot_of(ports_slot_grant_count);
  assign count_level = slot_ports_count_pick[count_slot];
  assign reserve_slot = fx_slot_of(reserve_pick);
  assign unreserve_slot = fx_slot_of(ports_slot_grant_unreserve);
  assign limbo_slot = fx_slot_of(limbo_pick);
  assign limbo_return_slot = fx_slot_of(ports_slot_grant_limbo_return);
  assign result_slot = fx_slot_of(ports_slot_grant_result);

  // Tree table reads
  assign upd_cache_tree_read_valid = slot_ports_want_tree != '0;
  assign upd_cache_tree_read_tree = slot_ports_tree[tree_slot];
  assign ports_slot_tree_data_valid = tree_pipe_valid_q[1];
  assign ports_slot_tree_data_slot = tree_pipe_slot_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_pipe_valid_q <= '0;
      tree_pipe_slot_q  <= '0;
    end else begin
      tree_pipe_valid_q <= {tree_pipe_valid_q[0], upd_cache_tree_read_valid};
      tree_pipe_slot_q  <= {tree_pipe_slot_q[0], tree_slot};
    end
  end

  // Node request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_port_valid_q <= 1'b0;
      req_q <= '0;
    end else if (req_load) begin
      req_valid_q <= mod_ports_req_valid || (read_pick != '0);
      req_port_valid_q <= mod_ports_req_valid || (read_pick != '0);
      req_q.kind  <= AccessLatchedRead;
      if (mod_ports_req_valid) begin
        req_q.requester <= mod_ports_req_engine ? RequesterWidth'(RequesterModify) :
            RequesterWidth'(RequesterUpdateBase) + RequesterWidth'(token_slot_q);
        req_q.id <= mod_ports_req_id;
      end else begin
        req_q.requester <= RequesterWidth'(RequesterUpdateBase) + RequesterWidth'(read_slot);
        req_q.id <= slot_ports_next_id[read_slot];
      end
    end
  end

  // The port has its own copy of the valid, whose only load is the pin, so
  // that it can be placed at the die edge. The node cache's request ready
  // takes most of the period behind this valid, and the copy that feeds the
  // arbitration sat too far from the pin for the few hundred ps left.
  assign upd_cache_req_valid = req_port_valid_q;
  assign upd_cache_req = req_q;

  // Count-add register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_slot_q  <= '0;
      count_add_q   <= '0;
    end else if (count_load) begin
      count_valid_q <= ports_slot_grant_count != '0;
      count_slot_q <= count_slot;
      count_add_q.id <= slot_ports_path_id[count_slot][count_level];
      count_add_q.entry <= slot_ports_path_index[count_slot][count_level];
      count_add_q.delta <= (slot_ports_kind[count_slot] == UpdateDelete) ? '1 : CountWidth'(1);
    end
  end

  assign upd_cache_count_add_valid = count_valid_q;
  assign upd_cache_count_add = count_add_q;

  // The node cache holds one count-add at a time and takes the next only
  // after it has applied the last, so one register follows the applied one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_held_q <= 1'b0;
      count_held_slot_q <= '0;
    end else begin
      if (count_accept) begin
        count_held_q <= 1'b1;
        count_held_slot_q <= count_slot_q;
      end else if (cache_upd_count_add_done) begin
        count_held_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      ports_slot_count_busy[s] = (count_valid_q && (count_slot_q == SlotWidth'(s))) ||
          (count_held_q && (count_held_slot_q == SlotWidth'(s)));
    end
  end

  // Leaf latch try register
  //
  // The oldest slot that wants a try is loaded here and tries in the next cycle, when the
  // register is its grant. The slot in the register is not picked again.
  assign try_slot = fx_slot_of(try_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      try_valid_q <= 1'b0;
      try_slot_q  <= '0;
      try_key_q   <= '0;
    end else begin
      try_valid_q <= try_pick != '0;
      if (try_pick != '0) begin
        try_slot_q <= try_slot;
        try_key_q  <= slot_ports_next_id[try_slot];
      end
    end
  end

  assign ports_latch_try_valid = try_valid_q;
  assign ports_latch_try_slot = try_slot_q;
  assign ports_latch_try_key = try_key_q;

  // Leaf latch release register
  //
  // The released key is read from the latch table at the pick and travels with the
  // release. The latch stays held until the release has left this register, so the key
  // cannot change in between.
  assign plain_slot = fx_slot_of(ports_slot_grant_plain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_slot_q  <= '0;
      release_key_q   <= '0;
    end else begin
      release_valid_q <= ports_slot_grant_plain != '0;
      if (ports_slot_grant_plain != '0) begin
        release_slot_q <= plain_slot;
        release_key_q  <= latch_ports_key[plain_slot];
      end
    end
  end

  assign ports_latch_release_valid = release_valid_q;
  assign ports_latch_release_slot  = release_slot_q;
  assign ports_latch_release_key   = release_key_q;

  // Node reservations from registers
  //
  // A picked slot's reserve leaves the request register in the next cycle, and the
  // allocator's answer comes back one cycle after that, when the answer register names the
  // slot as granted. The slot's goal and held count cannot change while it waits, and a slot
  // with a request or answer on the way is not picked again. An unreserve is granted at
  // once and reaches the allocator a cycle later, so the pool looks busy for that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= 1'b0;
      reserve_slot_q  <= '0;
      reserve_count_q <= '0;
    end else begin
      reserve_valid_q <= reserve_pick != '0;
      if (reserve_pick != '0) begin
        reserve_slot_q <= reserve_slot;
        reserve_count_q <= NodeIdWidth'(slot_ports_goal[reserve_slot] -
            slot_ports_node_held[reserve_slot]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_answer_q <= 1'b0;
      reserve_answer_slot_q <= '0;
    end else begin
      reserve_answer_q <= reserve_valid_q;
      if (reserve_valid_q) reserve_answer_slot_q <= reserve_slot_q;
    end
  end

  // The pool state of the decision cycle goes with the answer. A reserve refused beside
  // another slot's unreserve would otherwise see a pool that went quiet a cycle later and
  // report NO_SPACE, though the returned nodes were not yet counted in its decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_quiet_q <= 1'b0;
    end else begin
      pool_quiet_q <= mem_upd_pool_quiet;
    end
  end

  assign ports_slot_pool_quiet = pool_quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreserve_valid_q <= 1'b0;
      unreserve_count_q <= '0;
    end else begin
      unreserve_valid_q <= ports_slot_grant_unreserve != '0;
      if (ports_slot_grant_unreserve != '0) begin
        unreserve_count_q <= slot_ports_unreserve_part[unreserve_slot] ?
            NodeIdWidth'(slot_ports_node_held[unreserve_slot] - slot_ports_goal[unreserve_slot]) :
            NodeIdWidth'(slot_ports_node_held[unreserve_slot]);
      end
    end
  end

  assign upd_mem_reserve_valid = reserve_valid_q;
  assign upd_mem_reserve_count = reserve_count_q;
  assign upd_mem_unreserve_valid = unreserve_valid_q;
  assign upd_mem_unreserve_count = unreserve_count_q;

  // Limbo reservations, in the same two steps as node reservations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limbo_valid_q <= 1'b0;
      limbo_slot_q  <= '0;
      limbo_count_q <= '0;
    end else begin
      limbo_valid_q <= limbo_pick != '0;
      if (limbo_pick != '0) begin
        limbo_slot_q  <= limbo_slot;
        limbo_count_q <= 7'(slot_ports_target[limbo_slot] - slot_ports_limbo_held[limbo_slot]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limbo_answer_q <= 1'b0;
      limbo_answer_slot_q <= '0;
    end else begin
      limbo_answer_q <= limbo_valid_q;
      if (limbo_valid_q) limbo_answer_slot_q <= limbo_slot_q;
    end
  end

  assign upd_mem_limbo_reserve_valid = limbo_valid_q;
  assign upd_mem_limbo_reserve_count = limbo_count_q;
  assign upd_mem_limbo_unreserve_valid = ports_slot_grant_limbo_return != '0;
  assign upd_mem_limbo_unreserve_count = 7'(slot_ports_limbo_held[limbo_return_slot]);

  // Results
  assign result_fault = slot_ports_restarts[result_slot] == RestartCountWidth'(RestartLimit);
  assign result_failed = result_fault || slot_ports_no_space[result_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else if (result_load) begin
      result_valid_q <= ports_slot_grant_result != '0;
      result_q.ctx <= slot_ports_ctx[result_slot];
      result_q.status <= result_fault ? StatusMemError :
          slot_ports_no_space[result_slot] ? StatusNoSpace : StatusOk;
      result_q.changed <= !result_failed;
      result_q.replaced <= !result_fault && slot_ports_kind[result_slot] == UpdateOverwrite;
      result_q.key <= result_failed ? '0 : slot_ports_key[result_slot];
      result_q.value <= (result_fault || slot_ports_kind[result_slot] == UpdateInsert) ? '0 :
          slot_ports_old_value[result_slot];
    end
  end

  // Tree fault pulse, once per give-up as its result enters the register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_fault_q <= 1'b0;
    end else begin
      tree_fault_q <= result_load && (ports_slot_grant_result != '0) && result_fault;
    end
  end

  assign upd_disp_result_valid = result_valid_q;
  assign upd_disp_result = result_q;
  assign upd_fe_tree_fault = tree_fault_q;

  // Structural engine token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_start_q <= 1'b0;
      token_slot_q  <= '0;
    end else begin
      token_start_q <= ports_slot_grant_token != '0;
      if (ports_slot_grant_token != '0) token_slot_q <= fx_slot_of(ports_slot_grant_token);
    end
  end

  assign ports_mod_token_start = token_start_q;
  assign ports_mod_token_slot  = token_slot_q;

endmodule
