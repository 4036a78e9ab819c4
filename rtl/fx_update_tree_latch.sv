// Tree latches of the update slots, in shared and exclusive mode. Every slot
// holds a standing request until it is granted, and all grants of a cycle are
// decided together from the registered holders and the waiters' age order. A
// shared request passes when its tree has no exclusive holder and no older
// exclusive waiter. An exclusive request passes when its tree has no holder
// and no older waiter of either mode, so two grants of one cycle never include
// an exclusive one on the same tree. A holder that releases in this cycle no
// longer counts, so its waiter is granted on the same edge, unless the holder
// asks again at once and is older.
module fx_update_tree_latch
  import fx_pkg::*;
#(
    parameter int unsigned Slots     = NumUpdateSlots,
    parameter int unsigned TreeWidth = TreeIdWidth
) (
    input logic clk,
    input logic rst_n,

    input logic [Slots-1:0]                slot_tlatch_request_valid,
    input logic [Slots-1:0]                slot_tlatch_request_exclusive,
    input logic [Slots-1:0][TreeWidth-1:0] slot_tlatch_request_tree,
    input logic [Slots-1:0]                slot_tlatch_release,
    input logic [Slots-1:0]                slot_tlatch_reask,

    // Bit [t][s] is set when slot t is older than slot s
    input logic [Slots-1:0][Slots-1:0] slot_tlatch_older,

    output logic [Slots-1:0]                tlatch_slot_grant,
    output logic [Slots-1:0]                tlatch_slot_held,
    output logic [Slots-1:0]                tlatch_slot_exclusive,
    output logic [Slots-1:0][TreeWidth-1:0] tlatch_slot_tree
);

  logic [Slots-1:0]                held_q;
  logic [Slots-1:0]                exclusive_q;
  logic [Slots-1:0][TreeWidth-1:0] tree_q;

  logic [Slots-1:0]                waiting;
  logic [Slots-1:0]                queued;
  logic [Slots-1:0]                blocked;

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
              (exclusive_q[t] || slot_tlatch_request_exclusive[s])) begin
            blocked[s] = 1'b1;
          end
          if (queued[t] && slot_tlatch_older[t][s] &&
              (slot_tlatch_request_tree[t] == slot_tlatch_request_tree[s]) &&
              (slot_tlatch_request_exclusive[t] || slot_tlatch_request_exclusive[s])) begin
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
      tree_q      <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (tlatch_slot_grant[s]) begin
          held_q[s]      <= 1'b1;
          exclusive_q[s] <= slot_tlatch_request_exclusive[s];
          tree_q[s]      <= slot_tlatch_request_tree[s];
        end else if (slot_tlatch_release[s]) begin
          held_q[s] <= 1'b0;
        end
      end
    end
  end

  assign tlatch_slot_held      = held_q;
  assign tlatch_slot_exclusive = exclusive_q;
  assign tlatch_slot_tree      = tree_q;

endmodule
