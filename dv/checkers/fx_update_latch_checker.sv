// Assertions of the update engine's latch table, attached with bind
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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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

  // A parked slot always waits on a key that some slot holds
  a_park_on_held :
  assert property ((park_valid_q & ~park_key_held) == '0);

endmodule

bind fx_update_latch fx_update_latch_checker #(
    .Slots        (Slots),
    .Entries      (Entries),
    .LatchKeyWidth(LatchKeyWidth)
) u_fx_update_latch_checker (.*);
