// Formal harness of the tree latch table at a reduced size
module fx_update_tree_latch_formal
  import fx_pkg::*;
#(
    parameter  int unsigned Slots       = 4,
    parameter  int unsigned TreeWidth   = 1,
    parameter  int unsigned ParentWidth = 1,
    localparam int unsigned SlotWidth   = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic                                  clk,
    input logic [    Slots-1:0]                  request_valid,
    input logic [    Slots-1:0]                  request_exclusive,
    input logic [    Slots-1:0]                  request_local,
    input logic [    Slots-1:0]                  request_named,
    input logic [    Slots-1:0][  TreeWidth-1:0] request_tree,
    input logic [    Slots-1:0][ParentWidth-1:0] request_parent,
    input logic [    Slots-1:0]                release_valid,
    input logic [    Slots-1:0]                reask_valid,
    input logic                                start_valid,
    input logic [SlotWidth-1:0]                start_slot,
    input logic                                end_valid,
    input logic [SlotWidth-1:0]                end_slot
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic [Slots-1:0]                  grant;
  logic [Slots-1:0]                  held;
  logic [Slots-1:0]                  exclusive;
  logic [Slots-1:0]                  held_local;
  logic [Slots-1:0]                  held_named;
  logic [Slots-1:0][  TreeWidth-1:0] tree;
  logic [Slots-1:0][ParentWidth-1:0] parent;
  logic [Slots-1:0][      Slots-1:0] older_q;

  fx_update_tree_latch #(
      .Slots      (Slots),
      .TreeWidth  (TreeWidth),
      .ParentWidth(ParentWidth)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .slot_tlatch_request_valid    (request_valid),
      .slot_tlatch_request_exclusive(request_exclusive),
      .slot_tlatch_request_local    (request_local),
      .slot_tlatch_request_named    (request_named),
      .slot_tlatch_request_tree     (request_tree),
      .slot_tlatch_request_parent   (request_parent),
      .slot_tlatch_release          (release_valid),
      .slot_tlatch_reask            (reask_valid),
      .slot_tlatch_older            (older_q),
      .tlatch_slot_grant            (grant),
      .tlatch_slot_held             (held),
      .tlatch_slot_exclusive        (exclusive),
      .tlatch_slot_local            (held_local),
      .tlatch_slot_named            (held_named),
      .tlatch_slot_tree             (tree),
      .tlatch_slot_parent           (parent)
  );

  // Slots in use and their age order, kept as the update engine keeps them
  logic [Slots-1:0] busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= '0;
      older_q <= '0;
    end else begin
      if (end_valid) begin
        busy_q[end_slot] <= 1'b0;
      end
      if (start_valid) begin
        busy_q[start_slot] <= 1'b1;
        for (int s = 0; s < Slots; s++) begin
          older_q[start_slot][s] <= 1'b0;
          older_q[s][start_slot] <= busy_q[s];
        end
      end
    end
  end

  // Latches as the grants and releases report them, and last cycle's requests
  logic [Slots-1:0]                  model_held_q;
  logic [Slots-1:0]                  model_exclusive_q;
  logic [Slots-1:0]                  model_local_q;
  logic [Slots-1:0]                  model_named_q;
  logic [Slots-1:0][  TreeWidth-1:0] model_tree_q;
  logic [Slots-1:0][ParentWidth-1:0] model_parent_q;
  logic [Slots-1:0]                  waited_q;
  logic [Slots-1:0]                  waited_exclusive_q;
  logic [Slots-1:0]                  waited_local_q;
  logic [Slots-1:0]                  waited_named_q;
  logic [Slots-1:0][  TreeWidth-1:0] waited_tree_q;
  logic [Slots-1:0][ParentWidth-1:0] waited_parent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_held_q <= '0;
      model_exclusive_q <= '0;
      model_local_q <= '0;
      model_named_q <= '0;
      model_tree_q <= '0;
      model_parent_q <= '0;
      waited_q <= '0;
      waited_exclusive_q <= '0;
      waited_local_q <= '0;
      waited_named_q <= '0;
      waited_tree_q <= '0;
      waited_parent_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (grant[s]) begin
          model_held_q[s] <= 1'b1;
          model_exclusive_q[s] <= request_exclusive[s];
          model_local_q[s] <= request_local[s];
          model_named_q[s] <= request_named[s];
          model_tree_q[s] <= request_tree[s];
          model_parent_q[s] <= request_parent[s];
        end
        if (release_valid[s]) begin
          model_held_q[s] <= 1'b0;
        end
      end
      waited_q <= (request_valid & ~grant) | (release_valid & reask_valid);
      waited_exclusive_q <= request_exclusive;
      waited_local_q <= request_local;
      waited_named_q <= request_named;
      waited_tree_q <= request_tree;
      waited_parent_q <= request_parent;
    end
  end

  // Modes that cannot share a tree: anything beside an exclusive latch, an
  // unnamed shared latch beside a local one, and a local latch beside a local
  // or named shared latch on its own parent
  function automatic logic mode_conflict(
      input logic exclusive_a, input logic local_a, input logic named_a,
      input logic [ParentWidth-1:0] parent_a, input logic exclusive_b, input logic local_b,
      input logic named_b, input logic [ParentWidth-1:0] parent_b);
    logic same_node;
    same_node = (parent_a == parent_b);
    unique case ({
      exclusive_a || exclusive_b, local_a, local_b
    })
      3'b011:  return same_node;
      3'b010:  return same_node || !named_b;
      3'b001:  return same_node || !named_a;
      3'b000:  return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // A well-behaved slot: it requests only while busy and holding nothing, in
  // one mode, it keeps its request unchanged until the grant, it releases only
  // what it holds and never while requesting, and it ends holding and asking
  // nothing. A slot that releases to ask again asks in the next cycle, in the
  // mode, on the tree and parent it showed while releasing. A waiting shared
  // request may take a name, and keeps the name and its parent from then on,
  // while the parent of an unnamed shared request may change freely.
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        assume (!(request_exclusive[s] && request_local[s]));
        assume (!(request_named[s] && (request_exclusive[s] || request_local[s])));
        if (request_valid[s]) begin
          assume (busy_q[s] && !model_held_q[s] && !release_valid[s]);
        end
        if (waited_q[s]) begin
          assume (request_valid[s] && (request_exclusive[s] == waited_exclusive_q[s]) &&
                  (request_local[s] == waited_local_q[s]) &&
                  (request_tree[s] == waited_tree_q[s]) &&
                  (!waited_named_q[s] || request_named[s]) &&
                  (!(waited_local_q[s] || waited_named_q[s]) ||
                   (request_parent[s] == waited_parent_q[s])));
        end
        if (release_valid[s]) begin
          assume (model_held_q[s]);
        end
        if (reask_valid[s]) begin
          assume (release_valid[s]);
        end
      end
      if (start_valid) begin
        assume (32'(start_slot) < Slots && !busy_q[start_slot]);
      end
      if (end_valid) begin
        assume (32'(end_slot) < Slots && busy_q[end_slot] && !model_held_q[end_slot]);
        assume (!request_valid[end_slot] && !(start_valid && (start_slot == end_slot)));
      end
    end
  end

  // Conflicts between two slots of one tree. A holder that releases in the
  // cycle no longer conflicts.
  function automatic logic holder_conflict(input int s, input int t);
    return (t != s) && model_held_q[t] && !release_valid[t] &&
        (model_tree_q[t] == request_tree[s]) &&
        mode_conflict(
        model_exclusive_q[t],
        model_local_q[t],
        model_named_q[t],
        model_parent_q[t],
        request_exclusive[s],
        request_local[s],
        request_named[s],
        request_parent[s]
    );
  endfunction

  function automatic logic request_conflict(input int s, input int t);
    return (request_tree[t] == request_tree[s]) && mode_conflict(
        request_exclusive[t],
        request_local[t],
        request_named[t],
        request_parent[t],
        request_exclusive[s],
        request_local[s],
        request_named[s],
        request_parent[s]
    );
  endfunction

  function automatic logic waiter_conflict(input int s, input int t);
    return (t != s) && (request_valid[t] && !model_held_q[t] || release_valid[t] && reask_valid[t]) &&
        older_q[t][s] && request_conflict(s, t);
  endfunction

  function automatic logic reask_conflict(input int s, input int t);
    return (t != s) && release_valid[t] && reask_valid[t] && older_q[t][s] &&
        request_conflict(s, t);
  endfunction

  // Properties
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic conflict_held;
    logic conflict_older;
    logic conflict_reask;
    logic alone;
    logic together;

    always_comb begin
      conflict_held = 1'b0;
      conflict_older = 1'b0;
      conflict_reask = 1'b0;
      alone = 1'b1;
      together = 1'b1;
      for (int t = 0; t < Slots; t++) begin
        if (holder_conflict(s, t)) conflict_held = 1'b1;
        if (waiter_conflict(s, t)) conflict_older = 1'b1;
        if (reask_conflict(s, t)) conflict_reask = 1'b1;
        if ((t != s) && held[t] && (tree[t] == tree[s]) && mode_conflict(
                exclusive[t],
                held_local[t],
                held_named[t],
                parent[t],
                exclusive[s],
                held_local[s],
                held_named[s],
                parent[s]
            )) begin
          alone = 1'b0;
        end
        if ((t != s) && grant[t] && request_conflict(s, t)) begin
          together = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // An exclusive holder is alone on its tree, shared holders meet no
        // exclusive or local one, and local holders of one tree name
        // different parents
        if (held[s]) begin
          exclusive_alone : assert (alone);
        end

        // Grants in age order, only to a waiting slot, and never two
        // conflicting ones in one cycle
        if (grant[s]) begin
          grant_waiting : assert (request_valid[s] && !held[s]);
          grant_age_order : assert (!conflict_older);
          grant_no_holder : assert (!conflict_held);
          grant_together : assert (together);
        end

        // A waiter that conflicts with nothing is granted in its cycle
        if (request_valid[s] && !held[s] && !conflict_held && !conflict_older) begin
          grant_not_held_back : assert (grant[s]);
        end

        // Every grant is held until its one release, and no longer
        held_agrees : assert (held[s] == model_held_q[s]);
        if (held[s]) begin
          mode_agrees :
          assert (exclusive[s] == model_exclusive_q[s] && held_local[s] == model_local_q[s] &&
                  held_named[s] == model_named_q[s] && tree[s] == model_tree_q[s] &&
                  (!(held_local[s] || held_named[s]) || parent[s] == model_parent_q[s]));
        end

        slot_state : assert (busy_q[s] || (!model_held_q[s] && !waited_q[s]));

        // An older holder that releases to ask again keeps a younger waiter back
        if (request_valid[s] && !held[s] && conflict_reask) begin
          reask_holds_back : cover (request_exclusive[s]);
        end
        order_irreflexive : assert (!older_q[s][s]);
      end
    end
  end

  // The age order is a strict total order of the busy slots
  for (genvar s = 0; s < Slots; s++) begin : g_order
    logic total;
    logic transitive;

    always_comb begin
      total = 1'b1;
      transitive = 1'b1;
      for (int t = 0; t < Slots; t++) begin
        if (busy_q[s] && busy_q[t] && (t != s) && (older_q[s][t] == older_q[t][s])) begin
          total = 1'b0;
        end
        for (int u = 0; u < Slots; u++) begin
          if (busy_q[s] && busy_q[t] && busy_q[u] && older_q[s][t] && older_q[t][u] &&
              !older_q[s][u]) begin
            transitive = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        order_total : assert (total);
        order_transitive : assert (transitive);
      end
    end
  end

  // Reachability of the interesting grants
  logic [Slots-1:0] shared_grant;
  logic [Slots-1:0] exclusive_grant;
  logic [Slots-1:0] local_grant;
  logic             locals_together;

  assign shared_grant    = grant & ~request_exclusive & ~request_local;
  assign exclusive_grant = grant & request_exclusive;
  assign local_grant     = grant & request_local;

  // A named shared holder beside a local one of its tree, and a named shared
  // waiter held back by a local holder on its own node
  logic named_beside_local;
  logic named_held_back;

  always_comb begin
    named_beside_local = 1'b0;
    named_held_back = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      for (int t = 0; t < Slots; t++) begin
        if ((t != s) && held[s] && held[t] && held_named[s] && held_local[t] &&
            (tree[s] == tree[t])) begin
          named_beside_local = 1'b1;
        end
        if ((t != s) && request_valid[s] && !held[s] && request_named[s] && held[t] &&
            held_local[t] && !release_valid[t] && (tree[t] == request_tree[s]) &&
            (parent[t] == request_parent[s])) begin
          named_held_back = 1'b1;
        end
      end
    end
  end

  always_comb begin
    locals_together = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      for (int t = 0; t < Slots; t++) begin
        if ((t != s) && held[s] && held[t] && held_local[s] && held_local[t] &&
            (tree[s] == tree[t])) begin
          locals_together = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      two_shared_granted : cover ($countones(shared_grant) > 1);
      shared_beside_holder : cover (($countones(held & ~exclusive) > 0) && (shared_grant != '0));
      exclusive_after_wait : cover ((exclusive_grant & waited_q) != '0);
      all_trees_exclusive : cover ($countones(held & exclusive) > 1);
      exclusive_in_release_cycle :
      cover ((exclusive_grant != '0) && ((release_valid & held) != '0));
      younger_shared_held_back : cover ((request_valid & ~held & ~grant & ~request_exclusive) != '0
                                        && (held & exclusive) == '0);
      two_local_one_tree : cover (locals_together);
      local_beside_local : cover ((local_grant != '0) && ((held & held_local) != '0));
      named_shared_beside_local : cover (named_beside_local);
      named_shared_held_back : cover (named_held_back);
      local_at_shared_release :
      cover ((local_grant != '0) && ((release_valid & held & ~exclusive & ~held_local) != '0));
    end
  end

endmodule
