// Assertions of the update engine's leaf latch and tree latch tables, attached with bind
module fx_update_latch_checker
  import fx_pkg::*;
#(
    parameter  int unsigned Slots         = NumUpdateSlots,
    parameter  int unsigned Entries       = 10,
    parameter  int unsigned LatchKeyWidth = NodeIdWidth + 1,
    localparam int unsigned SlotWidth     = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned EntryWidth    = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           slot_latch_try_valid,
    input logic [    SlotWidth-1:0]                                       slot_latch_try_slot,
    input logic [   EntryWidth-1:0]                                       slot_latch_try_entry,
    input logic [LatchKeyWidth-1:0]                                       slot_latch_try_key,
    input logic                                                           latch_slot_try_granted,
    input logic                                                           slot_latch_release_valid,
    input logic [    SlotWidth-1:0]                                       slot_latch_release_slot,
    input logic [   EntryWidth-1:0]                                       slot_latch_release_entry,
    input logic [LatchKeyWidth-1:0]                                       slot_latch_release_key,
    input logic [        Slots-1:0][        Slots-1:0]                    slot_latch_older,
    input logic                                                           latch_slot_handoff_valid,
    input logic [    SlotWidth-1:0]                                       latch_slot_handoff_slot,
    input logic [        Slots-1:0][      Entries-1:0]                    held_q,
    input logic [        Slots-1:0][      Entries-1:0][LatchKeyWidth-1:0] key_q,
    input logic [        Slots-1:0]                                       park_valid_q,
    input logic [        Slots-1:0][   EntryWidth-1:0]                    park_entry_q,
    input logic [        Slots-1:0][LatchKeyWidth-1:0]                    park_key_q
);

  logic [LatchKeyWidth-1:0] release_key;
  logic try_key_held;
  logic try_waits;
  logic [Slots-1:0] parked_waiter;
  logic [Slots-1:0] waiter;
  logic [Slots-1:0] park_key_held;
  logic exclusive;

  // Whether a waiter is older than the given slot
  function automatic logic older_waiter(input logic [Slots-1:0] waiters,
                                        input logic [SlotWidth-1:0] slot);
    logic found;
    found = 1'b0;
    for (int t = 0; t < Slots; t++) begin
      if (waiters[t] && slot_latch_older[t][slot]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  assign release_key = key_q[slot_latch_release_slot][slot_latch_release_entry];

  // Waiters on the released latch, and the holders of each key
  always_comb begin
    try_key_held = 1'b0;
    park_key_held = '0;
    exclusive = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      for (int e = 0; e < Entries; e++) begin
        if (held_q[s][e] && (key_q[s][e] == slot_latch_try_key)) begin
          try_key_held = 1'b1;
        end
        for (int t = 0; t < Slots; t++) begin
          if (held_q[s][e] && (key_q[s][e] == park_key_q[t])) begin
            park_key_held[t] = 1'b1;
          end
          for (int f = 0; f < Entries; f++) begin
            if (((s != t) || (e != f)) && held_q[s][e] && held_q[t][f] &&
                (key_q[s][e] == key_q[t][f])) begin
              exclusive = 1'b0;
            end
          end
        end
      end
    end
    try_waits = slot_latch_try_valid && try_key_held && slot_latch_release_valid &&
        (slot_latch_try_key == release_key);
    for (int s = 0; s < Slots; s++) begin
      parked_waiter[s] = slot_latch_release_valid && park_valid_q[s] &&
          (park_key_q[s] == release_key);
      waiter[s] = parked_waiter[s] || (try_waits && (slot_latch_try_slot == SlotWidth'(s)));
    end
  end

  // Latches as the grants, hand-offs and releases report them
  logic [Slots-1:0][Entries-1:0] model_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held_q <= '0;
    end else begin
      if (slot_latch_release_valid) begin
        model_held_q[slot_latch_release_slot][slot_latch_release_entry] <= 1'b0;
      end
      if (latch_slot_handoff_valid) begin
        model_held_q[latch_slot_handoff_slot][park_entry_q[latch_slot_handoff_slot]] <= 1'b1;
      end
      if (latch_slot_try_granted) begin
        model_held_q[slot_latch_try_slot][slot_latch_try_entry] <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A slot tries only a free entry of its own, and only when not parked
  a_try_legal :
  assert property (slot_latch_try_valid |->
                   32'(slot_latch_try_entry) < Entries &&
                   !held_q[slot_latch_try_slot][slot_latch_try_entry] &&
                   !park_valid_q[slot_latch_try_slot]);

  // Every latch is held from its grant or hand-off to its one release
  a_held_agrees :
  assert property (held_q == model_held_q);

  // A release carries the key of the entry it releases
  a_release_key :
  assert property (slot_latch_release_valid |->
                   held_q[slot_latch_release_slot][slot_latch_release_entry] &&
                   slot_latch_release_key == release_key);

  // No node or anchor is latched by two slots at once
  a_exclusive :
  assert property (exclusive);

  // A free key is granted at once, a held one only by a hand-off
  a_free_granted :
  assert property (slot_latch_try_valid && !try_key_held |-> latch_slot_try_granted);
  a_try_handoff :
  assert property (slot_latch_try_valid && try_key_held && latch_slot_try_granted |->
                   try_waits && !older_waiter(
      waiter, slot_latch_try_slot
  ));

  // A release goes to the oldest slot parked on its key, if one waits
  a_handoff_parked :
  assert property (latch_slot_handoff_valid |-> parked_waiter[latch_slot_handoff_slot]);
  a_handoff_oldest :
  assert property (latch_slot_handoff_valid |-> !older_waiter(waiter, latch_slot_handoff_slot));
  a_handed_on :
  assert property (parked_waiter != '0 |->
                   latch_slot_handoff_valid || (latch_slot_try_granted && try_waits));

  // A parked slot always waits on a key that some slot holds, for an entry in range
  a_park_on_held :
  assert property ((park_valid_q & ~park_key_held) == '0);

  for (genvar s = 0; s < Slots; s++) begin : g_park
    a_park_entry_range :
    assert property (park_valid_q[s] |-> 32'(park_entry_q[s]) < Entries);
  end

endmodule

bind fx_update_latch fx_update_latch_checker #(
    .Slots        (Slots),
    .Entries      (Entries),
    .LatchKeyWidth(LatchKeyWidth)
) u_fx_update_latch_checker (.*);

module fx_update_tree_latch_checker
  import fx_pkg::*;
#(
    parameter int unsigned Slots       = NumUpdateSlots,
    parameter int unsigned TreeWidth   = TreeIdWidth,
    parameter int unsigned ParentWidth = NodeIdWidth
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [Slots-1:0]                    slot_tlatch_request_valid,
    input logic [Slots-1:0]                    slot_tlatch_request_exclusive,
    input logic [Slots-1:0]                    slot_tlatch_request_local,
    input logic [Slots-1:0]                    slot_tlatch_request_named,
    input logic [Slots-1:0][    TreeWidth-1:0] slot_tlatch_request_tree,
    input logic [Slots-1:0][  ParentWidth-1:0] slot_tlatch_request_parent,
    input logic [Slots-1:0]                    slot_tlatch_release,
    input logic [Slots-1:0]                    slot_tlatch_reask,
    input logic [Slots-1:0][        Slots-1:0] slot_tlatch_older,
    input logic [Slots-1:0]                    tlatch_slot_grant,
    input logic [Slots-1:0]                    tlatch_slot_held,
    input logic [Slots-1:0]                    tlatch_slot_exclusive,
    input logic [Slots-1:0]                    tlatch_slot_local,
    input logic [Slots-1:0]                    tlatch_slot_named,
    input logic [Slots-1:0][    TreeWidth-1:0] tlatch_slot_tree,
    input logic [Slots-1:0][  ParentWidth-1:0] tlatch_slot_parent
);

  // Latches as the grants and releases report them
  logic [Slots-1:0] model_held_q;
  logic [Slots-1:0] model_exclusive_q;
  logic [Slots-1:0] model_local_q;
  logic [Slots-1:0] model_named_q;
  logic [Slots-1:0][ParentWidth-1:0] model_parent_q;
  logic [Slots-1:0] waited_q;
  logic [Slots-1:0] waited_exclusive_q;
  logic [Slots-1:0] waited_local_q;
  logic [Slots-1:0] waited_named_q;
  logic [Slots-1:0][TreeWidth-1:0] waited_tree_q;
  logic [Slots-1:0][ParentWidth-1:0] waited_parent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held_q <= '0;
      model_exclusive_q <= '0;
      model_local_q <= '0;
      model_named_q <= '0;
      model_parent_q <= '0;
      waited_q <= '0;
      waited_exclusive_q <= '0;
      waited_local_q <= '0;
      waited_named_q <= '0;
      waited_tree_q <= '0;
      waited_parent_q <= '0;
    end else begin
      model_held_q <= (model_held_q | tlatch_slot_grant) & ~slot_tlatch_release;
      for (int s = 0; s < Slots; s++) begin
        if (tlatch_slot_grant[s]) begin
          model_exclusive_q[s] <= slot_tlatch_request_exclusive[s];
          model_local_q[s] <= slot_tlatch_request_local[s];
          model_named_q[s] <= slot_tlatch_request_named[s];
          model_parent_q[s] <= slot_tlatch_request_parent[s];
        end
      end
      waited_q <= slot_tlatch_request_valid & ~tlatch_slot_grant;
      waited_exclusive_q <= slot_tlatch_request_exclusive;
      waited_local_q <= slot_tlatch_request_local;
      waited_named_q <= slot_tlatch_request_named;
      waited_tree_q <= slot_tlatch_request_tree;
      waited_parent_q <= slot_tlatch_request_parent;
    end
  end

  // Modes that cannot share a tree: anything beside an exclusive latch, an
  // unnamed shared latch beside a local one, and a local latch beside a local
  // or named shared latch on its own parent
  function automatic logic conflict(input logic exclusive_a, input logic local_a,
                                    input logic named_a, input logic [ParentWidth-1:0] parent_a,
                                    input logic exclusive_b, input logic local_b,
                                    input logic named_b, input logic [ParentWidth-1:0] parent_b);
    if (exclusive_a || exclusive_b) return 1'b1;
    if (local_a && local_b) return parent_a == parent_b;
    if (local_a) return !named_b || (parent_a == parent_b);
    if (local_b) return !named_a || (parent_a == parent_b);
    return 1'b0;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic alone;
    logic conflict_held;
    logic conflict_older;
    logic together;

    always_comb begin
      alone = 1'b1;
      conflict_held = 1'b0;
      conflict_older = 1'b0;
      together = 1'b1;
      for (int t = 0; t < Slots; t++) begin
        if (t != s) begin
          if (tlatch_slot_held[t] && tlatch_slot_held[s] &&
              (tlatch_slot_tree[t] == tlatch_slot_tree[s]) &&
              conflict(tlatch_slot_exclusive[t], tlatch_slot_local[t], tlatch_slot_named[t],
                       tlatch_slot_parent[t], tlatch_slot_exclusive[s], tlatch_slot_local[s],
                       tlatch_slot_named[s], tlatch_slot_parent[s])) begin
            alone = 1'b0;
          end
          if (tlatch_slot_held[t] && !slot_tlatch_release[t] &&
              (tlatch_slot_tree[t] == slot_tlatch_request_tree[s]) &&
              conflict(tlatch_slot_exclusive[t], tlatch_slot_local[t], tlatch_slot_named[t],
                       tlatch_slot_parent[t], slot_tlatch_request_exclusive[s],
                       slot_tlatch_request_local[s], slot_tlatch_request_named[s],
                       slot_tlatch_request_parent[s])) begin
            conflict_held = 1'b1;
          end
          if ((slot_tlatch_request_valid[t] && !tlatch_slot_held[t] ||
               slot_tlatch_release[t] && slot_tlatch_reask[t]) && slot_tlatch_older[t][s] &&
              (slot_tlatch_request_tree[t] == slot_tlatch_request_tree[s]) &&
              conflict(slot_tlatch_request_exclusive[t], slot_tlatch_request_local[t],
                       slot_tlatch_request_named[t], slot_tlatch_request_parent[t],
                       slot_tlatch_request_exclusive[s], slot_tlatch_request_local[s],
                       slot_tlatch_request_named[s], slot_tlatch_request_parent[s])) begin
            conflict_older = 1'b1;
          end
          if (tlatch_slot_grant[t] && tlatch_slot_grant[s] &&
              (slot_tlatch_request_tree[t] == slot_tlatch_request_tree[s]) &&
              conflict(slot_tlatch_request_exclusive[t], slot_tlatch_request_local[t],
                       slot_tlatch_request_named[t], slot_tlatch_request_parent[t],
                       slot_tlatch_request_exclusive[s], slot_tlatch_request_local[s],
                       slot_tlatch_request_named[s], slot_tlatch_request_parent[s])) begin
            together = 1'b0;
          end
        end
      end
    end

    // An exclusive holder is alone on its tree, an unnamed shared holder
    // meets no local one, and a local holder meets no local or named shared
    // holder on its parent
    a_exclusive_alone :
    assert property (alone);

    // Grants in age order, only to a waiting slot, never two conflicting ones
    // together. A holder that releases in the cycle no longer conflicts, and
    // one that releases to ask again counts as a waiter.
    a_grant_waiting :
    assert property (tlatch_slot_grant[s] |-> slot_tlatch_request_valid[s] && !tlatch_slot_held[s]);
    a_grant_age_order :
    assert property (tlatch_slot_grant[s] |-> !conflict_older && !conflict_held);
    a_grant_together :
    assert property (together);
    a_grant_not_held_back :
    assert property (slot_tlatch_request_valid[s] && !tlatch_slot_held[s] && !conflict_held &&
                     !conflict_older |-> tlatch_slot_grant[s]);

    // Every grant is held until its one release, and no longer, in its mode
    a_held_agrees :
    assert property (tlatch_slot_held[s] == model_held_q[s]);
    a_mode_agrees :
    assert property (tlatch_slot_held[s] |->
                     tlatch_slot_exclusive[s] == model_exclusive_q[s] &&
                     tlatch_slot_local[s] == model_local_q[s] &&
                     tlatch_slot_named[s] == model_named_q[s] &&
                     (!(model_local_q[s] || model_named_q[s]) ||
                      tlatch_slot_parent[s] == model_parent_q[s]));

    // A well-behaved slot asks only while it holds nothing, keeps its request
    // until the grant, and releases only what it holds. A shared request may
    // take a name while it waits, and keeps it and its parent from then on.
    a_request_unheld :
    assert property (slot_tlatch_request_valid[s] |-> !model_held_q[s] && !slot_tlatch_release[s]);
    a_request_stable :
    assert property (waited_q[s] |-> slot_tlatch_request_valid[s] &&
                     slot_tlatch_request_exclusive[s] == waited_exclusive_q[s] &&
                     slot_tlatch_request_local[s] == waited_local_q[s] &&
                     slot_tlatch_request_tree[s] == waited_tree_q[s] &&
                     (!waited_named_q[s] || slot_tlatch_request_named[s]) &&
                     (!(waited_local_q[s] || waited_named_q[s]) ||
                      slot_tlatch_request_parent[s] == waited_parent_q[s]));
    a_request_one_mode :
    assert property (slot_tlatch_request_valid[s] |->
                     !(slot_tlatch_request_exclusive[s] && slot_tlatch_request_local[s]) &&
                     !(slot_tlatch_request_named[s] &&
                       (slot_tlatch_request_exclusive[s] || slot_tlatch_request_local[s])));
    a_release_held :
    assert property (slot_tlatch_release[s] |-> model_held_q[s]);

    // Two waiters are always ordered, or both could be granted at once
    a_older_strict :
    assert property (!slot_tlatch_older[s][s]);
    for (genvar t = 0; t < Slots; t++) begin : g_pair
      if (t != s) begin : g_other
        a_older_total :
        assert property (slot_tlatch_request_valid[s] && slot_tlatch_request_valid[t] |->
                         slot_tlatch_older[s][t] != slot_tlatch_older[t][s]);
      end
    end
  end

endmodule

bind fx_update_tree_latch fx_update_tree_latch_checker #(
    .Slots      (Slots),
    .TreeWidth  (TreeWidth),
    .ParentWidth(ParentWidth)
) u_fx_update_tree_latch_checker (.*);
