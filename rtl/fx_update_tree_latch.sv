// Tree latches of the update slots, in shared, exclusive and local mode. A
// local latch names a level-1 node, the parent of the leaf that a split will
// change, and two local latches of one tree conflict only when they name the
// same parent. A shared latch may name the level-1 node of its path too, and
// then it conflicts only with a local latch on that node. Every slot holds a standing request until it is granted, and
// all grants of a cycle are decided together from the registered holders and
// the waiters' age order. A request passes when its tree has no conflicting
// holder and no older conflicting waiter, so two grants of one cycle never
// conflict. A holder that releases in this cycle no longer counts, so its
// waiter is granted on the same edge, unless the holder asks again at once
// and is older.
module fx_update_tree_latch
  import fx_pkg::*;
#(
    parameter int unsigned Slots       = NumUpdateSlots,
    parameter int unsigned TreeWidth   = TreeIdWidth,
    parameter int unsigned ParentWidth = NodeIdWidth
) (
    input logic clk,
    input logic rst_n,

    input logic [Slots-1:0]                  slot_tlatch_request_valid,
    input logic [Slots-1:0]                  slot_tlatch_request_exclusive,
    input logic [Slots-1:0]                  slot_tlatch_request_local,
    input logic [Slots-1:0]                  slot_tlatch_request_named,
    input logic [Slots-1:0][  TreeWidth-1:0] slot_tlatch_request_tree,
    input logic [Slots-1:0][ParentWidth-1:0] slot_tlatch_request_parent,
    input logic [Slots-1:0]                  slot_tlatch_release,
    input logic [Slots-1:0]                  slot_tlatch_reask,

    // Bit [t][s] is set when slot t is older than slot s
    input logic [Slots-1:0][Slots-1:0] slot_tlatch_older,

    output logic [Slots-1:0]                  tlatch_slot_grant,
    output logic [Slots-1:0]                  tlatch_slot_held,
    output logic [Slots-1:0]                  tlatch_slot_exclusive,
    output logic [Slots-1:0]                  tlatch_slot_local,
    output logic [Slots-1:0]                  tlatch_slot_named,
    output logic [Slots-1:0][  TreeWidth-1:0] tlatch_slot_tree,
    output logic [Slots-1:0][ParentWidth-1:0] tlatch_slot_parent
);

  logic [Slots-1:0]                  held_q;
  logic [Slots-1:0]                  exclusive_q;
  logic [Slots-1:0]                  local_q;
  logic [Slots-1:0]                  named_q;
  logic [Slots-1:0][  TreeWidth-1:0] tree_q;
  logic [Slots-1:0][ParentWidth-1:0] parent_q;

  logic [Slots-1:0]                  waiting;
  logic [Slots-1:0]                  queued;
  logic [Slots-1:0]                  blocked;

  // Modes of one tree that cannot be held together: anything beside an
  // exclusive latch, a local latch beside an unnamed shared one, and a local
  // latch beside a local or named shared one on its parent
  function automatic logic fx_conflict(input logic exclusive_a, input logic local_a,
                                       input logic named_a, input logic [ParentWidth-1:0] parent_a,
                                       input logic exclusive_b, input logic local_b,
                                       input logic named_b, input logic [ParentWidth-1:0] parent_b);
    return exclusive_a || exclusive_b || ((local_a || local_b) &&
        ((parent_a == parent_b) || (!local_a && !named_a) || (!local_b && !named_b)));
  endfunction

  // A holder that releases to ask again keeps its place among the waiters
  assign waiting = slot_tlatch_request_valid & ~held_q;
  assign queued  = waiting | (slot_tlatch_release & slot_tlatch_reask);

  // Grant decision
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      blocked[s] = 1'b0;
      for (int t = 0; t < Slots; t++) begin
        if (t != s) begin
          if (held_q[t] && !slot_tlatch_release[t] && (tree_q[t] == slot_tlatch_request_tree[s]) &&
              fx_conflict(
                  exclusive_q[t],
                  local_q[t],
                  named_q[t],
                  parent_q[t],
                  slot_tlatch_request_exclusive[s],
                  slot_tlatch_request_local[s],
                  slot_tlatch_request_named[s],
                  slot_tlatch_request_parent[s]
              )) begin
            blocked[s] = 1'b1;
          end
          if (queued[t] && slot_tlatch_older[t][s] &&
              (slot_tlatch_request_tree[t] == slot_tlatch_request_tree[s]) &&
              fx_conflict(
                  slot_tlatch_request_exclusive[t],
                  slot_tlatch_request_local[t],
                  slot_tlatch_request_named[t],
                  slot_tlatch_request_parent[t],
                  slot_tlatch_request_exclusive[s],
                  slot_tlatch_request_local[s],
                  slot_tlatch_request_named[s],
                  slot_tlatch_request_parent[s]
              )) begin
            blocked[s] = 1'b1;
          end
        end
      end
    end
  end

  assign tlatch_slot_grant = waiting & ~blocked;

  // Holders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '0;
      exclusive_q <= '0;
      local_q     <= '0;
      named_q     <= '0;
      tree_q      <= '0;
      parent_q    <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (tlatch_slot_grant[s]) begin
          held_q[s]      <= 1'b1;
          exclusive_q[s] <= slot_tlatch_request_exclusive[s];
          local_q[s]     <= slot_tlatch_request_local[s] && !slot_tlatch_request_exclusive[s];
          named_q[s]     <= slot_tlatch_request_named[s];
          tree_q[s]      <= slot_tlatch_request_tree[s];
          parent_q[s]    <= slot_tlatch_request_parent[s];
        end else if (slot_tlatch_release[s]) begin
          held_q[s] <= 1'b0;
        end
      end
    end
  end

  assign tlatch_slot_held      = held_q;
  assign tlatch_slot_exclusive = exclusive_q;
  assign tlatch_slot_local     = local_q;
  assign tlatch_slot_named     = named_q;
  assign tlatch_slot_tree      = tree_q;
  assign tlatch_slot_parent    = parent_q;

endmodule
